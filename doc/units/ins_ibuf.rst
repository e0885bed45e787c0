Ingress buffer (ins_ibuf)
=========================

Credit budget for ins_rx
------------------------

The ingress buffer holds 1,024 cells. Of these, ``ins_rx`` may cover at most
**598 cells** with the credits it advertises, summed over both VCs and all
three classes. The other 426 cells are held back: 390 for the bank placement
margin of the cell buffer (see the cell buffer's specification, section Bank
placement margin) and 36 for the cells of dropped TLPs, which ``ins_rx``
credits back itself while the buffer frees them up to two cycles after their
descriptor (two descriptors a cycle, nine cells each).

A TLP with ``d`` data credits occupies at most ``1 + ceil(d/2)`` cells. The
largest TLP of each class occupies:

========= ===== ==============================================================
Class     Cells Largest TLP
========= ===== ==============================================================
Posted    9     4-DW header, 256-byte payload and digest (69 DW)
NP        2     AtomicOp CAS with a 32-byte operand, 4-DW header and digest
CPL       9     3-DW header, 256-byte payload and digest (68 DW)
========= ===== ==============================================================

With ``H`` header and ``D`` data credits of one type, those TLPs occupy at most
``H + ceil((H + D) / 2)`` cells, and at most ``2H`` for NP. The sum over the
six types and two VCs must not exceed 598.

``ins_rx`` must also admit at most **256 TLPs** at once, counting its header
credits of all six types and both VCs and any TLP it writes beyond its
credits. The pending FIFO (see Enqueue and tags) holds 256 TLPs and has no
backpressure, so this bound is what keeps it from overflowing.

Design
------

The buffer stores every TLP of its port as a chain of cells in a banked cell
buffer (``ins_cellbuf``) of eight banks of 128 cells, with four write lanes,
one read lane per plane plus one for the local queues, and free lanes for
every source of frees. A TLP is known inside the buffer by its *TLP id*, the
address of its first cell, which stays unique while the TLP is stored.

A TLP passes through these stages:

#. Cells from ``ins_rx`` are written as they arrive, and each cell's address
   is linked to the previous cell of its TLP.
#. The descriptor is paired with the chain, and the TLP is dropped, placed on
   a local queue, or queued for enqueue.
#. Each copy to be forwarded gets a tag and is enqueued to ``ins_seq``.
#. ``ins_seq`` pushes the reserved copy back with its plane and metadata, and
   the tag is appended to the ready list of that plane and egress.
#. A plane grants the head of a ready list, and that plane's reader streams
   the TLP's cells toward it.

Ports
-----

The ports are those of the unit interfaces. This table lists only what the
buffer adds to them.

======================== =====================================================
Port                     Behaviour of this unit
======================== =====================================================
``i_cell``, ``i_desc``   Taken in every cycle, no backpressure
``o_credit_ret``         Registered, one cycle after the storage is freed
``o_enq``                Registered, three cycles after the descriptor when
                         nothing is queued ahead of it
``i_ready``              Taken in every cycle, visible to the planes next cycle
``o_plane_req``,         Registered heads of the ready lists
``o_plane_req_cells``
``o_plane_cell``         Head of the reader's prefetch FIFO, a flop output
``o_plane_empty``        Combinational, includes the pushes of the cycle
``o_local_p``,           Registered, four cycles after the descriptor of an
``o_local_np``           empty queue
======================== =====================================================

Writes and pairing
------------------

Cells never stall. Lane ``w`` is written at the address that the cell buffer
allocates in the same cycle, and unless the cell starts a TLP, the link of the
previous cell is set to it (``cell_next[prev] = addr``). The addresses of the
TLP being written are also collected, up to nine. When its last cell is
written, the list of addresses goes into a chain FIFO of 32 entries. Chains
wait there at most nine cycles for their descriptors, at two a cycle, so the
FIFO cannot overflow.

Descriptors are registered once, so the chain is always in the FIFO when its
descriptor is paired, even when the descriptor arrives in the cycle of the last
cell. Descriptors pair with chains in order, two a cycle. The pairing cycle
does the following for each action:

============= ================================================================
Action        At pairing
============= ================================================================
ACT_FWD       Queued for enqueue
ACT_BCAST     Queued for enqueue
ACT_LOCAL     Every cell but the first is freed, and the TLP goes to the
              posted local queue if it is posted, else to the non-posted one
ACT_UR        Every cell but the first is freed, and the TLP goes to the
              non-posted local queue with ``ur`` set
ACT_DROP      Every cell is freed. No credit is returned
============= ================================================================

Only the first cell of a local TLP is ever read, so the rest is freed at once.

Enqueue and tags
----------------

Forwarded and broadcast TLPs wait in a pending FIFO of 256 entries, in
descriptor order. Each cycle, lane 0 takes the head. A forwarded TLP is
enqueued whole. A broadcast TLP is enqueued once per destination in its
``dest_mask``, in ascending port order, one destination a cycle, and leaves
the FIFO with its last copy. Lane 1 takes the next TLP only if lane 0 finished
its TLP in that cycle and the next one is forwarded.

Every copy gets a tag from a free bitmap of 1,024 tags. Two candidate tags
are found a cycle ahead, the lowest and the highest free tag other than the
current candidates, so the search is off the enqueue path. Lane 0 takes the
low candidate and lane 1 the high one. Without a candidate, enqueue waits. A
tag stays allocated until the last cell of its copy has been read from the
cell buffer.

For a forwarded TLP, ``bucket`` is the one from ``ins_rx``. A broadcast copy
gets the bucket of its own destination, computed as the balancer defines it
(base ``(egress - ingress - 1) mod NUM_PORTS``, plus the requester-ID hash when
IDO is set). With the first copy, the number of copies is written to a count
kept per TLP id.

Ready lists
-----------

Each (plane, egress) pair has a ready list. A list is a linked list over the
tag space, with its head, the head's cell count and its tail in registers, and
a link store of next tag and next cell count per tag. The metadata of every
pushed copy is kept per tag. Two pushes a cycle can append to any lists,
including both to one list, and a grant can pop a list in the same cycle. A
list therefore holds any number of tags, and the pushes never stall.

``o_plane_req[k][e]`` is the list's valid bit and ``o_plane_req_cells[k][e]``
the head's cell count. Both are registers, so in cycle t they show every push
and grant up to cycle t-1.

Plane readers
-------------

Each plane has one reader. A grant in cycle t copies the head's tag, TLP id,
data credits and metadata into a context FIFO of two entries, which matches
the two granted TLPs that a plane may keep per input. The reader fetches the
cells of the oldest context in order, starting at the TLP id and following the
links.

A fetch is presented to the cell buffer only while the four-entry prefetch FIFO
has room for it, counting the read in flight. A fetch that loses its bank is
simply presented again in the next cycle, so a lost bank read costs that
connection one cycle, never a cell. The next fetch can be of the next TLP, so
a reader starts a new TLP every cycle when its TLPs have one cell. Read data
goes into the prefetch FIFO, whose head is ``o_plane_cell``. A cell leaves in
every cycle in which it is valid and ``i_plane_cell_ready`` is high. The first
cell of a TLP granted in cycle t is on ``o_plane_cell`` in cycle t+3 at the
earliest, because the grant is registered before the first read.

For a forwarded TLP, each cell is freed in the cycle its read is granted. When
the last cell's read is granted, the tag is freed and the TLP's credits are
returned.

For a broadcast copy, the reader keeps the addresses it read. When the last
read of a copy is granted, the copy count of the TLP id is decremented, with
several readers finishing copies of one TLP in the same cycle counted
together. The reader that brings the count to zero frees the TLP's cells from
its saved addresses, one a cycle, and returns the credits with the last one.
While a reader is freeing one broadcast TLP, it holds the last read of its next
broadcast copy, so that it never has two to free.

Local queues
------------

The posted and the non-posted local queue are linked lists over TLP ids. When
a queue's head register is empty, the buffer reads the first cell of the next
TLP through the local read lane (the posted queue first) and shows it on
``o_local_p`` or ``o_local_np``. A pop in a cycle with the head valid frees the
first cell and returns the TLP's credits. The non-posted queue also takes
local completions.

Credits and plane emptiness
---------------------------

Credits are returned as ``{1, data_credits}`` for the VC and class of the
descriptor. The sources are the last read of a forwarded TLP, the last free of
a broadcast TLP and the pop of a local TLP, up to ``2 * NUM_PLANES + 2`` in one
cycle. They are summed per VC and class and registered, so ``o_credit_ret``
follows the free by one cycle. Dropped TLPs return nothing.

``o_plane_empty[k]`` is high when every ready list of plane k is empty, no push
for plane k arrives in this cycle, and reader k has no context, no read in
flight and no cell in its prefetch FIFO.

Reset
-----

``i_rst_n`` clears every list, FIFO, tag and free list. While it is low, no
cell, descriptor, push or grant is taken, and every valid output is low. A TLP
can be written in the first cycle after reset. RAM contents, link stores and
per-tag records are not reset, because nothing reads them before writing them.

Storage
-------

============================ ============ ==================================
Store                        Entries      Bits per entry
============================ ============ ==================================
Cell buffer (RAM)            1,024        256
Cell links                   1,024        10
Tag records (TLP id,         1,024        16
credits, broadcast)
Tag metadata                 1,024        49
Ready list links             1,024        14
Broadcast copy counts        1,024        5
Local queue links and info   1,024        26
Chain FIFO                   32           94
Pending FIFO                 256          63
============================ ============ ==================================

Apart from the cell RAM, these stores are flops.

Assertions
----------

=========================== ==================================================
Label                       Property
=========================== ==================================================
a_at_most_two_ends          At most two cells a cycle end a TLP
a_continuation_open         A cell that does not start a TLP continues one
a_chain_ready               Every descriptor finds its chain
a_ncells_match0/1           A kept TLP's ``ncells`` equals its chain length
a_pending_room              The pending FIFO never overflows
a_bcast_has_destination     A broadcast TLP has at least one destination
a_tag_free_live             Only an allocated tag is freed
a_push_plane_in_range,      A push names an existing plane and egress
a_push_dst_in_range
a_grant_requested           A plane grants only a non-empty list
a_grant_room                A grant finds room in the reader's contexts
a_prefetch_room             Read data always finds room in the prefetch FIFO
a_copy_count_live           A finished broadcast copy has a count to decrement
a_one_load, a_load_data     One local load at a time, and its data returns
=========================== ==================================================

The cell buffer's own assertions, among them every write finding a bank and
the free count staying at or above the margin, run inside the buffer.

Verification
------------

The unit test in ``dv/units/ibuf`` runs at 16 ports and 4 planes. Its Python
model plays ``ins_rx`` (TLPs of one to nine cells, at most two starts and two
ends a cycle, descriptors zero to eight cycles late, the credit budget above),
``ins_seq`` (every enqueue checked field by field against the descriptor,
pushes in random order to random planes), four planes (random grants of
non-empty lists with at most two open grants, random ready) and ``ins_cfg``
(random pops of the local queues). It checks the request registers in every
cycle, that every cell reaches the plane exactly once and in order with the
pushed metadata, that no tag is enqueued again before its copy is granted,
that ``o_plane_empty`` never reads 1 while anything for the plane is held, and
after draining, that the credits returned per VC and class equal those of
every TLP that was not dropped.

======================= =======================================================
Test                    What it drives
======================= =======================================================
``random_traffic``      Every action at random with backpressure, then a drain
``reset_mid_traffic``   A reset with every queue busy, then new traffic from
                        the first cycle after it, then a drain
``near_full``           Planes and local pops stopped until the budget of 598
                        cells is used, then full-rate writes at the budget
``bank_conflicts``      Four cells written every cycle while all four readers
                        read at full rate. Every reader loses its bank in more
                        than 40% of its reads (831 to 965 of about 1,960), and
                        no cell is lost or duplicated
``broadcast_and_local`` 30% broadcast TLPs, local and UR TLPs with slow pops
``broadcast_flood``     Half broadcasts among one- and two-cell TLPs at full
                        rate with 256 TLPs admitted. The pending FIFO reaches
                        254 entries and never overflows
======================= =======================================================

All six pass on the simulator and on Verilator at seed 1, in under a minute
each. Each test also fails if the simulator log reports a
failed design assertion. With ``IBUF_PORTS=4 IBUF_PLANES=2`` in the
environment and ``-GNUM_PORTS=4 -GNUM_PLANES=2`` passed to
``tools/cocotb_sim.sh``, the same tests run at the layout size. That run was
made by hand on Verilator and passed, and ``make test`` does not repeat it.

============================================ ======= ===========================
Latency (``random_traffic``, shortest seen)   Cycles  Design value
============================================ ======= ===========================
Descriptor to ``o_enq``                       3       3
Grant to first cell on ``o_plane_cell``       3       3
============================================ ======= ===========================

Known limitations
-----------------

* Each broadcast holds the TLPs behind it for one cycle per destination.
  Under a stream of broadcasts the pending FIFO fills to its bound of 256
  TLPs, and ``ins_rx`` then runs out of credits.
* The margin of 390 cells for bank placement is large. It follows from the
  bank depth, as the cell buffer's specification shows.
* The per-tag and per-TLP stores and the FIFOs are flops, about 145,000 per
  port.
* The ingress read takes three cycles against the architecture's budget of
  two. Fetching the first cell in the grant cycle saves one, but a synthesis
  run of the unit then missed the clock on the path from
  ``i_plane_grant_dst`` through the tag store and the bank arbitration, so the
  grant is registered first.
* The test runs at one port number and at 16 ports and 4 planes only.
