ins_seq
=======

``ins_seq`` is the ingress sequencing unit, one per port. It holds the
virtual output queues of its port, numbers every TLP in its stream, reserves
reorder-buffer space at the egress in sequence order, and binds each reserved
TLP to a plane before handing it to the ready FIFOs of ``ins_ibuf``. A stream
is (egress, VC, class) of this ingress, and a domain is (egress, VC).

The unit is split into modules in ``rtl/seq``, one per file:

=================== ==========================================================
Module              Contents
=================== ==========================================================
``ins_seq``         Enqueue register and decode, numbering, barriers, link
                    writes, the per-stream list and request state, sends,
                    fast arrivals
``ins_seq_pick``    Registered request choice (two picks a cycle) and the
                    choice of arrivals sent at once
``ins_seq_met``     Met pointers of NP and CPL streams and their link reads
``ins_seq_flight``  Requests in flight on two lanes, ``o_resv_req``, answer
                    matching and hand-off to binding
``ins_seq_bind``    Field table, plane lookups and ready pushes
``ins_seq_table``   Tag table in two banks by tag parity, with a write stage per
                    bank and a slot per stream for a link write that waits
``ins_seq_rr``      Two round-robin picks (lowest at or above a pointer,
                    highest below it) by priority trees
=================== ==========================================================

The types ``seq_ptr_t`` (a list entry) and ``seq_link_t`` (a link as the
pointers take it) are in ``ins_pkg``, because several of these modules share
them. The lane field of ``seq_ptr_t`` is always zero, because the tables are
banked by tag and no longer kept per enqueue lane.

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
     - TLPs to queue, lane 0 first, accepted without backpressure and
       registered before they are decoded
   * - ``o_resv_req[NUM_PORTS]``
     - out
     - ``resv_req_t``
     - Reservation request to each egress, at most one a cycle each and two in all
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
     - Bound TLPs for the ready FIFOs, complete metadata, in the cycle of the
       lookup answer on the same lane
   * - ``o_bind_pending[NUM_PLANES]``
     - out
     - logic
     - A lookup answer names the plane in this cycle, so a push to it is made

Queues and numbering
--------------------

The enqueues are registered at the input, and every TLP is decoded in the
cycle after it is presented. Every enqueued TLP is appended to the linked
lists of its stream. The stream keeps the TLPs that have not been granted yet
in two ways: one list in arrival order, which the met pointers walk, and two
lists by the parity of the sequence number, which the requests walk. A list
entry is named by its tag.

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
``rid_hash``. A descriptor with class code 3 is not queued.

Storage
-------

Tables with an entry per tag are held in ``ins_seq_table``, which splits the
384 tags into two banks by tag parity. Each bank is an ``ins_ram_2p`` of 192
words (one read and one write a cycle, data one cycle after the read). A
table with two copies keeps the same words in both, and read lane *j* reads
copy *j*. A table with one copy serves two reads a cycle only if they name
different banks, and its reader is built so that they always do.

.. list-table::
   :header-rows: 1

   * - Table
     - Entry
     - Written at
     - Read by
     - Copies and RAMs
   * - Links in order (``u_order``)
     - The next TLP of the stream: its tag, barrier and whether it is exempt
       from the barrier (22 bits)
     - The tag of the TLP before it, when an NP or CPL TLP is appended
     - Two met pointers a cycle, one a bank
     - One copy, 2 banks of 192 x 22 stored 47 bits wide
   * - Links two ahead (``u_skip``)
     - The TLP two numbers later in the stream: its tag and cell count
       (13 bits)
     - The tag of the TLP two before it, the tail of its parity list
     - Two request pointers a cycle, one a request lane
     - Two copies, 2 banks each, of 192 x 13 stored 47 bits wide
   * - Fields (``u_bind.u_info``)
     - Bucket, RO, IDO, dword count and stored barrier (``seq_info_t``, 29 bits)
     - The TLP's own tag, at enqueue
     - Two binds a cycle, one a bind lane
     - Two copies, 2 banks each, of 192 x 29 stored 47 bits wide

Storing 47 bits lets the wrapper lay each bank on three ``fakeregfile_64x64``
instead of six ``fakeregfile_32x46``. The second copies of the links two
ahead and of the fields are there because two requests and two binds a cycle
read two tags of any parity. Posted streams have no met pointer, so they write
no link in order.

Every write is presented in the cycle of the enqueue decode, registered in the
write stage of its bank and written in the next cycle. The two enqueues of a
cycle carry tags of different parity (``ins_ibuf``'s tag rule), so the field
writes never meet on a bank.

The links are written at the tag of an earlier TLP of the stream, which can lie
in either bank, so two link writes of a cycle could meet. To avoid that, an
enqueue writes a link table only on the bank of its own tag, which the other
enqueue of the cycle never uses. A link that lies in the other bank waits in a
slot of its stream until an enqueue of that stream whose own tag lies in the
link's bank, or until it is dropped. The link tables keep one slot for each NP
and CPL stream (links in order) and one for each list of every stream (links
two ahead), each holding the link's address and value.

An enqueue of a stream (or, for the links two ahead, of a list) has at most two
links to place: the link held in the slot and its own new link, which goes at
the stream's newest TLP. It writes whichever of them lies on the bank of its
own tag and holds the other. Two enqueues of one stream in one cycle are taken
lane 0 first, and lane 1 finds in the slot what lane 0 left there.

The wait is bounded by construction. A slot holds a link only if its address
differs in parity from the tag of the stream's newest TLP (of the list, for the
links two ahead). This holds after reset, when every slot is empty. At an
enqueue, the new link's address is that newest tag, so the held link and the
new link lie on different banks. The one on the bank of the enqueue's own tag
is written, and the other, if there is one, differs in parity from that tag,
which is now the newest. An enqueue that writes no link (its list was empty)
keeps this as well. Every enqueue therefore writes at most one link a
table on its own bank, the two write stages of a table take at most one write
each a cycle, no write is ever lost, and the links waiting at once are at most
one a slot (64 in order and 192 two ahead at full size). A held link is taken
forward by its reader with one compare: the met pointer of the stream, or the
request of the list, compares its read address with the address held in its
own slot. A read also takes forward the write stage of its bank.

A held link is dropped in the cycle after the TLP at its address is granted,
because both readers are done with a link by then (a met pointer reads the link
of a TLP before that TLP is met, and a request reads the link two ahead when it
is sent). Its tag can then be freed and given to another stream, whose links at
that tag a late write would otherwise overwrite. No new link can be written at
a tag in the cycle after its TLP's grant, because a granted TLP is the oldest of
its stream and no longer counted.

Flops hold the state per stream (the tail of each parity list, count of queued
TLPs, requests sent and stale, retry and retry gap, next sequence number, the
request pointer of each parity list with its cell count and the parity whose
turn it is, and for NP and CPL streams the met pointer with its barrier), the
posted count and ID barriers per domain, the slots of the link tables, and the
pipelines.
Class 3 streams are never used and have no flops.

Met pointers
------------

Each NP and CPL stream has a met pointer that walks its list in order. The
TLP under the pointer is met when the domain's granted posted count has
reached its barrier (a 12-bit half-range compare, safe because fewer than
2,048 posted TLPs of a domain can be live). A CPL with RO is met at once. The
pointer never moves back, so a result is latched and a later wrap of the count
cannot undo it. An NP or CPL TLP is requested only after the met pointer has
passed it.

The pointer keeps the barrier of the TLP under it in flops. A TLP that arrives
while the pointer waits at the end of its list is met on arrival if every
posted TLP of its domain is already granted (or it is a CPL with RO), and is
otherwise loaded under the pointer. Moving onto a TLP already in the list reads
its link. One such read is chosen a cycle for each bank of the link table,
round robin among the pointers whose TLP has its tag in that bank, a cycle
ahead of the read, so one stream's pointer walks a TLP every three cycles while
it reads.

Requests
--------

A stream can be chosen when its list has a TLP not yet requested, fewer than
four of its requests will be outstanding after the send, its met pointer has
passed that TLP (NP and CPL), it is not in its retry gap, and, if it was
denied and has had no grant since, none of its requests is outstanding. This
choice uses flops only. Each egress picks one of its streams round robin, and
two egresses are then chosen from opposite ends of a round-robin pointer. The
picks are priority trees. The choice is registered, together with a one-hot
copy of each pick, and in the next cycle the two requests are formed from the
request pointers and sent. The request pointer, which drives the read
address of every macro of the two-ahead link table, is selected through the
one-hot copy. The round-robin pointers are taken past the choice
held in the register, so the pointer update stays off the choice path.

A TLP that arrives alone at a stream with nothing else to request, and is met
on arrival, is sent in its enqueue cycle, on a request lane and to an egress
that the registered choice leaves free. Every other TLP is queued and chosen
from the next cycle on: one whose stream has other TLPs to request, two TLPs
of one stream in one cycle, and an arrival whose egress or both lanes are
taken. Such an arrival does not fill a free slot of the choice in its enqueue
cycle, which keeps the late enqueue off the choice path.

Requests in flight are held on two lanes, one per send, and the reservation
request ports are decoded from the lane registers. Matching an answer takes
the stream and lane decode from registers one cycle ahead.

A stream sends its TLPs in order, so its sends alternate between its two
parity lists, and each list keeps a request pointer to its first TLP not yet
requested. Sending a TLP reads its link two ahead if the stream holds that
TLP, and the pointer of that list takes it from the RAM output a cycle later,
a cycle before the list's next turn. One stream can therefore send a request
every cycle, and no link read takes its address from the data of another read
in the same cycle. An arrival that is one of the first two TLPs not yet
requested is loaded into the pointer of its list. An arrival sent at once is
loaded as well, which keeps the late send decision off the pointers. Its list
is then empty, and the next TLP of that list replaces it when it arrives.

At request an NP or CPL TLP, other than a CPL with RO, has its barrier
restamped with the domain's granted posted count. The restamped value travels
with the request and is put in ``meta.barrier`` at binding. A posted TLP
carries its ID barrier. A chosen request is dropped, and not sent, if its
stream is denied or in its retry gap in the cycle of the send.

Answers and go-back
-------------------

An answer is matched with its request by its egress and arrival time. A grant
adds one to the granted posted count for a posted TLP and sends the TLP to
binding with ``meta.seq`` and ``meta.pool`` from the answer. A deny makes every
later request of the stream that is still outstanding stale, and moves the
request pointers back to the denied TLP and the TLP after it. The denied
request carried its own tag and cell count. The TLP after it is the oldest
request of the stream still in flight, or, if none is, the request pointer of
its list already holds it. The next request of the stream carries ``retry``.
Stale answers must be denies; a grant among them is an assertion failure.

A stream retries at once after a first deny, and the TLPs behind the retry are
requested right after it, one a cycle. If the retry is denied as well, the
stream waits before it requests again, so that streams without space do not
take the request slots of streams that have it. The wait is counted in ticks
of ``GAP_TICK`` (4) cycles: 2 ticks after the second deny with no grant
between them, then 4 and 8 ticks after each further deny, so between 5 and 32
cycles. Each stream counts on its own phase of the tick (the stream index
mod 4), which spreads the retries of one port over the tick. From the second
deny until its next grant the stream keeps at most one request outstanding.
Its next request may be chosen in the cycle before that answer is due,
because it is sent only if the answer is a grant. The answer does not say why
a request was denied, nor when space frees, so the gap is a timed guess. The design specification (Exit bound) gives the
wait for a reservation and the conditions on the reorder buffer that it
needs.

Binding
-------

Up to two grants arrive a cycle, each on the lane of its request. The fields
of a TLP are read from the field table one cycle before its answer, from the
lane in flight, so a grant is looked up on ``o_bal_req`` in the cycle after
the answer. A grant keeps its lane, and moves to lane 0 if lane 0 has no
grant, so lookups and pushes fill lane 0 first. The TLP is pushed to
``o_ready`` with the plane of the answer in the cycle of the answer. The
grants of one stream are pushed to every plane in sequence order.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Enqueue to request on ``o_resv_req``, lone arrival at an idle stream, met, lane and egress free
     - 2
   * - Enqueue to request on ``o_resv_req``, any other TLP
     - 4 or more
   * - Deny answer to the retry on ``o_resv_req``, first deny, stream and egress chosen at once
     - 2 or 3
   * - Request to answer
     - 3 (``RESV_LATENCY``)
   * - Answer to lookup on ``o_bal_req``
     - 1
   * - Lookup to answer
     - 2 (``BAL_LATENCY``)
   * - Lookup answer to push on ``o_ready``
     - 0

A TLP of any class on an idle port, whose domain has no posted TLP waiting, is
therefore pushed 8 cycles after its enqueue. One stream reaches one request a
cycle, and the unit makes two requests and two binds a cycle.

Reset
-----

``i_rst_n`` clears every count, pointer state, barrier register, the enqueue
register's valid bits, every pipeline valid bit, the valid bit of every write
stage and every link slot. Tables and the held words are not reset. No request, lookup or push
is made while reset is asserted, and an enqueue in the first cycle after reset
is accepted.

Assertions
----------

The unit asserts that no descriptor has class code 3, that answers arrive
exactly when requests are due and name the requested VC and class, that a
grant carries the sequence number of the stream's oldest queued TLP, that no
grant arrives while stale answers are due, that the two chosen requests go to
different egresses, that the two met-pointer reads are for different streams
and banks,
that at most two grants arrive in a cycle, that the request and met counts stay
within the list, that no more than four requests of a stream are outstanding,
that lookups fill lane 0 first, that lookup answers arrive exactly when due and
name a plane that exists, that the two flight lanes hold requests to
different egresses, that each one-hot pick matches the registered choice,
that the two write lanes of a table never write one address in one cycle,
that no write stage takes more than one write a cycle, that the two enqueues
of a cycle write the link tables on different banks, that a held link and a new
link of one slot never lie on one bank, so that no held link is overwritten
before it is written, that the reads of a table with one copy name different
banks, and that every tag, slot and RAM address is in range.

Verification
------------

The unit testbench (``dv/units/seq``) runs at 4 ports and 2 planes on the
simulator and on Verilator. It drives enqueues, answers requests from a fake
egress that enforces sequence order, the window deny at 64, the deny state and
retries, and denies at random for lack of space, and answers lookups from a
fake balancer with random planes. The scoreboard checks numbering, barriers,
restamps, lookups, pushes, per-stream push order, ``o_bind_pending`` and that
every TLP is pushed exactly once. Tags are handed out as ``ins_ibuf`` does:
lane 0 takes an even tag, or an odd one when no even tag is free and lane 1
then waits, and lane 1 takes an odd tag. The harness also holds two lone
``ins_seq_table`` instances with six slots (one copy, and a copy per read),
which the module ``test_seq_table`` drives as streams of links against a model
of its own, and counts link writes held in a slot, link reads taken forward,
and the most links held at once in each table.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_numbering_and_binds``
     - Random traffic, every request granted, two requests and two binds in
       one cycle
   * - ``test_go_back``
     - Space denies and window denies, retries, stale answers and the retry
       back-off
   * - ``test_posted_not_held``
     - NP and CPL denied for ever while posted TLPs keep binding
   * - ``test_np_waits_for_posted``
     - A read behind 200 posted writes whose grants are held back, and a CPL
       with RO that passes them
   * - ``test_sequence_wrap``
     - One posted stream of 4,396 TLPs, past the 12-bit wrap, at one request a
       cycle
   * - ``test_reset_mid_traffic``
     - Reset under traffic and an enqueue in the first cycle after it
   * - ``test_met_pointer_walk``
     - Reads and completions interleaved with posted writes on two egresses,
       the writes denied for 300 cycles, so the met pointers walk their lists
   * - ``test_two_a_cycle``
     - One-cell writes to four egresses, enqueued two a cycle, leave as two
       requests and two binds a cycle (at least 1.95 a cycle over 600 cycles)
   * - ``test_idle_timing``
     - 48 lone TLPs of all three classes and 1 to 9 cells, each to its own idle
       stream, 12 cycles apart, every request granted. Each is requested 2
       cycles after its enqueue and pushed 8 cycles after it
   * - ``test_deny_stall``
     - A posted stream of 300 one-cell TLPs with one request denied once. The
       retry follows the deny answer within 3 cycles, and the stream loses at
       most 6 cycles of grants
   * - ``test_deny_backoff``
     - The same request denied three times in a row. The retries follow the
       deny answers after at most 3 cycles, then 8 to 11 and 16 to 19 cycles
   * - ``test_link_bank_waits``
     - Two enqueues a cycle paired so that the links they write meet on a
       bank, for 12,000 cycles over the 24 streams of 4 egresses, with 5% and
       then 40% random denies so that the lists grow long. Links are held,
       held links are read in the next cycle, and every TLP is numbered,
       requested and pushed in order. Prints the most links held at once in
       each table
   * - ``test_tags_near_full``
     - Reads and completions held until all 384 tags are in use, so that
       lane 0 carries odd tags, with the same pairing, then released
   * - ``test_table_held_writes`` (``test_seq_table``)
     - Two slots taking turns on both lanes of a lone table, so that the new
       links meet on a bank and one is held, with a read of both links in the
       next cycle on each table form
   * - ``test_table_same_slot``
     - Both lanes of a cycle in one slot, as two enqueues of one stream, and
       in two slots, with reads of the links of the cycle before
   * - ``test_table_near_full``
     - 4,000 cycles of random turns over every tag, tags freed with their
       held links dropped, and reads of held, staged and written links

The tests print the retry delays and the cycles of grants lost. At the commit
that added them one deny cost 5 cycles of grants, with the retry 2 cycles
after the deny answer, and three denies in a row cost 41 cycles.

With the link slots the thirteen ``test_seq`` tests and the three
``test_seq_table`` tests pass on both simulators at 4 ports
(``make build/test/seq/sim/test_seq.ok`` and the same for ``verilator`` and
``test_seq_table``), and the thirteen ``test_seq`` tests pass on Verilator at
16 ports and 4 planes when ``-GNUM_PORTS=16 -GNUM_PLANES=4`` is added to the
test command by hand. ``test_two_a_cycle`` binds 2.00 TLPs a cycle.
``test_link_bank_waits`` paired 11,411 enqueues whose link tails share a bank,
held 4,594 links in order and 8,515 two ahead, took 743 and 2,345 reads
forward, and held at most 16 links in order and 48 two ahead at once, which is
every slot at 4 ports.

A run on the simulator, whose unwritten RAM words read as
unknown, found a met pointer that reached the end of its list in the cycle in
which two TLPs of its stream arrived. It loaded lane 1's TLP when lane 0's was
met on arrival by the posted count but not counted as met, and then read a
link that was never written. Verilator read that word as a known value, and no
test failed there. That fault is fixed.

Synthesis
---------

The unit alone at 16 ports and 4 planes (``make synth-unit UNIT=ins_seq``)
gives the figures below at the slow corner with the RAM macros mapped. The
tables lay 30 ``fakeregfile_64x64`` (122,880 bits) where the copies per lane
and read port laid 96 macros (356,352 bits) at the same 384 tags. The link
slots cost 5,030 flop bits more than the bank queues they replace (16,372 flop
bits and +181.3 ps with the queues, at commit 2b261b4).

=================================== ===========================================
Figure                              Value
=================================== ===========================================
Worst slack                         +38.6 ps (commit f3ef959)
Flop bits                           21,402
RAM macros                          30 ``fakeregfile_64x64``
RAM bits                            122,880
=================================== ===========================================

The flop bits by group, counted from the netlist at commit 2b261b4, with the
link slots taken from their widths and the table registers by difference at
commit f3ef959:

=================================================== =========
Group                                               Flop bits
=================================================== =========
Tails, two a stream (96 streams)                    1,728
Request pointers (tag) and their cell counts        2,496
Next sequence number                                1,152
Queued count                                        864
Requests sent and stale, retry, retry gap, back-off 1,344
Parity whose turn it is                             96
Met pointers of 64 NP and CPL streams               2,048
ID barriers, 8 a domain (32 domains)                3,072
Granted posted count per domain                     384
Link slots (64 of 32 bits, 192 of 23 bits)          6,464
Table write stages, drops and read registers        454
Enqueue register, choice, flights, binding stages   1,300
=================================================== =========

The worst paths run from the registered request choice through the request
pointers into the first flight stage (+38.6 ps), and from the enqueue register
through the choice of the write on each bank into the slots of the links two
ahead (+69.7 ps). A drop is kept off the second path. It clears a slot's
valid bit at the end, and a dropped link that lies on the lane's bank may still
be written, which is harmless because its tag is not yet free. The older stages
of the flights are searched for the go-back a cycle ahead of the answer. A one-line change of the RTL has moved
the worst slack by up to about 0.25 ns in this unit, so a figure holds only for
the RTL it was measured on.

Limitations
-----------

The link slots hold 6,464 flop bits, which is most of the growth of the unit
over the bank queues. A slot keeps a link until its stream's next enqueue of
the right parity, so under the pairing of ``test_link_bank_waits`` nearly every
slot is full at once (16 of 16 in order and 48 of 48 two ahead at 4 ports).
Storing the address without its parity bit, which the stream's newest tag
implies, would save 256 bits.

The second copies of the links two ahead and of the fields lay 12 of the 30
macros. They can go only if the two requests of a cycle always read tags of
different parity, which the request choice does not yet guarantee.

The fake egress does not model the floor, the shared pool or the claimant,
only their effect as random and forced denies.

The unit holds 21,402 flop bits against the goal of 9,500. The state per
stream and per domain is most of it, led by the link slots (6,464 bits), the
ID barriers (3,072 bits), the request pointers and tails.

The wait from a stream's first request to its grant is bounded by the
reorder buffer's claimant rules only given a figure for the time from a grant
to the return of its space, which has none (design specification, Exit
bound). The effect of the retry at once and of
the requests sent behind it on the hot-domain and all-to-all runs has not
been measured.
