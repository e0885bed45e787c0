Ingress buffer (ins_ibuf)
=========================

Credit budget for ins_rx
------------------------

The ingress buffer holds 1,024 cells in sixteen banks of 64. Of these,
``ins_rx`` may cover at most **764 cells** with the credits it advertises,
summed over both VCs and all three classes. The other 260 cells are held
back: 206 for the bank placement margin and 54 for the cells of dropped TLPs,
which ``ins_rx`` credits back itself while the buffer frees them up to three
cycles after their descriptor (two descriptors a cycle, nine cells each).

The placement margin is the cell buffer's ``M = (W - 1) D + B - W + 2`` with
``W`` = 4 writes, ``D`` = 64 cells a bank and ``B`` = 16 banks, which is
3 x 64 + 16 - 4 + 2 = **206** cells. Writes go to the four banks ranked first
by free count, from a ranking one cycle old. If at least 206 cells are free,
fewer than four banks with two or more free cells would hold at most
3 x 64 + 13 x 1 = 205, so four banks with at least two free cells exist, and
each keeps at least one after the one write it can take during the ranking
cycle. This holds whatever order cells are freed in, and the cell buffer's
specification shows that the (W - 1) D term cannot be avoided. The margin
leaves 1,024 - 206 = 818 cells that credits and dropped TLPs may occupy.

A TLP with ``d`` data credits occupies at most ``ceil(d/2) + 1`` cells (a
4-DW header and a digest around the payload, eight dwords a cell). With ``H``
header and ``D`` data credits of one type, those TLPs occupy at most
``H + min(D, floor((D + H) / 2))`` cells. The sum over the six types and two
VCs, plus the header cells of TLPs that overflow their credits, must not
exceed 764. The ``ins_rx`` budgets use all 764 (Receive unit specification,
Flow-control credits).

``ins_rx`` must also admit at most **256 TLPs** at once into the pending
queue and the local queues, counting its header credits of all six types and
both VCs and the Deassert_INTx messages of a link fall. A TLP that overflows
its credits is dropped at pairing and reaches neither. The pending queue (see
Enqueue and tags) holds 256 TLPs and has no backpressure, so this bound is
what keeps it from overflowing. The present credits admit at most
242 + 4 = 246.

Design
------

Cells from ``ins_rx`` are written in the cycle they arrive, write lane ``w``
to the bank ranked ``w`` by free count, into a banked cell buffer (``ins_cellbuf``) of sixteen single-port
banks of 64 cells, one ``fakeram7_64x256`` macro each, with four write lanes,
two read lanes per plane reader and one for the local queues. Writes take
their banks first and never stall. Four writes, eight plane reads and the
local read use at most 13 of the 16 banks in a cycle.

Every TLP has a descriptor that holds the addresses of all its cells, at most
nine, so no reader follows a link from cell to cell. A TLP passes through
these stages:

#. The cell addresses of the TLP being written are collected, and the list
   goes into a chain FIFO of 12 entries after its last cell is written.
#. The descriptor is paired with the list, and the TLP is dropped, placed on
   a local queue, or queued for enqueue.
#. Each copy to be forwarded gets a tag, its descriptor is written to the
   descriptor store, and it is enqueued to ``ins_seq``.
#. ``ins_seq`` pushes the reserved copy back with its plane and metadata. The
   metadata is written to the metadata store and the tag is appended to the
   ready list of that plane and egress.
#. A plane grants the head of a ready list. That plane's reader fetches the
   descriptor and metadata and streams the cells toward the plane.

Ports
-----

The ports are those of the unit interfaces. This table lists only what the
buffer adds to them.

======================== =====================================================
Port                     Behaviour of this unit
======================== =====================================================
``i_cell``, ``i_desc``   Taken in every cycle, no backpressure
``o_credit_ret``         Registered, one cycle after the last cell leaves or
                         the local pop
``o_enq``                Registered, three cycles after the descriptor when
                         nothing is queued ahead of it
``i_ready``              Taken in every cycle, visible to the planes next
                         cycle
``o_plane_req``,         Registered heads of the ready lists
``o_plane_req_cells``
``o_plane_cell``         Head slot of the reader's prefetch buffer, or the read
                         data for it in the cycle it returns, held until taken
                         with ``i_plane_cell_ready``
``o_plane_empty``        Combinational, includes the pushes of the cycle
``o_local_p``,           Registered, four cycles after the descriptor of an
``o_local_np``           empty queue
======================== =====================================================

Writes and pairing
------------------

Cells never stall. Lane ``w`` is written at the address that the cell buffer
allocates in the same cycle, and the address is added to the list of the TLP
being written. The list is built a cycle after the cells are written, from
registered addresses. The lane flags are decoded in the write cycle into each
cell's position in its TLP and the chain it closes, so the next cycle only
selects addresses, because the addresses arrive late from the cell buffer. A
descriptor follows its last cell by at most two cycles and pairs a cycle
later, and any k cycles in a row end at most 2k + 1 TLPs, so at most 9 chains
wait at once and the FIFO of 12 cannot overflow.
Descriptors are registered once inside the buffer, and a chain finished in the
pairing cycle is taken straight from the builder, so every descriptor finds its
chain. Descriptors pair with chains in order, two a
cycle. The pairing cycle does the following for each action:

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

Enqueue and tags
----------------

Forwarded and broadcast TLPs wait in a pending queue of 256 entries, in
descriptor order, with their cell lists. The queue is held in two RAM banks
by slot parity behind a front of eight entries in flops. The broadcast flag
and destination mask of the two oldest entries are also kept in registers,
worked out a cycle ahead for every pop count, so that the enqueue decision
starts from flops. The bank addresses follow from the queue pointers alone. Each cycle, lane 0
takes the head. A forwarded TLP is enqueued whole. A broadcast TLP is enqueued
once per destination in its ``dest_mask``, in ascending port order, one
destination a cycle, and leaves the queue with its last copy. Lane 1 takes the
next TLP only if lane 0 finished its TLP in that cycle and the next one is
forwarded.

Every copy gets a tag from a free bitmap of ``IBUF_TAGS`` = 384 tags. A TLP
takes a tag only when it is enqueued to ``ins_seq``. Dropped, local and UR
TLPs take none, and neither does a TLP that overflows its credits. Lane 0
takes an even tag and lane 1 an odd one, each the lowest free tag of its
parity found a cycle ahead, so that the two descriptor writes of a cycle go to
different banks. When no even tag is free, lane 0 takes the odd one and lane 1
waits a cycle, so the two tags enqueued in one cycle always differ in parity,
but lane 0 can carry an odd tag. A tag stays allocated until the last cell of
its copy has been read.

The tag space covers everything that can hold a tag at once, so no TLP ever
waits for one:

========================================= =====
Holder                                    Tags
========================================= =====
Header credits of all types and VCs       242
Deassert_INTx messages of a link fall     4
Broadcast copies beyond the header credit 112
each broadcast TLP holds, 8 slots x 14
Tags freed but not yet offered (four      10
readers over two cycles, two candidates)
Total                                     368
========================================= =====

A broadcast TLP therefore waits at the head of the pending queue only for a
broadcast slot. ``a_tag_for_head`` checks that the head never finds no tag,
and ``test_ibuf.broadcast_burst`` fills every slot with broadcasts to every
other port. If the header credits grow, the table must still fit 384.

For a forwarded TLP, ``bucket`` is the one from ``ins_rx``. A broadcast copy
gets the bucket of its own destination, computed as the balancer defines it
(base ``(egress - ingress - 1) mod NUM_PORTS``, plus the requester-ID hash when
IDO is set). A broadcast TLP also takes one of eight broadcast slots, which
holds its count of copies still to be read. A broadcast waits at the head of
the pending queue while all eight slots are in use.

Ready lists
-----------

Each (plane, egress) pair has a ready list of tags. A list keeps its head and
the entry behind it, each with its cell count and push lane, and its tail in
flops. The rest of the list is a chain of links in RAM: for each plane, one
link bank per push lane, and a bit per tag that says which lane wrote that
tag's link. Two pushes a cycle can append to any lists, including both to one
list, so the lists never stall. A push into a list whose entries are all held
in flops is taken into them directly.

When a grant takes the head, the entry behind it becomes the head in the next
cycle, and the list reads the link of the new last entry held in flops. A
plane has one link read a cycle. It goes to the list granted in that cycle,
and otherwise to the lowest-numbered list that holds only its head while
more entries wait in links. An entry that arrives from a link read cannot have
its own link read in the same cycle, so a list that is granted in two
consecutive cycles can hide its request for one cycle.

Link writes are held for one cycle before they reach the banks and the lane
bits, because their addresses fan out to every tag. A link is never read in
the cycle it is written, so the only write that can still be pending at a read
is the held one. The held writes of the read cycle are kept for one more cycle
and matched against the registered read address when the data returns, which
keeps the late grant off the comparison, and a match takes the held link
instead of the old word.

``o_plane_req[k][e]`` is the list's head valid bit and
``o_plane_req_cells[k][e]`` the head's cell count. Both are registers. A push
in cycle t shows in cycle t+1. While a list holds a TLP its request is low for
at most one cycle at a time.

Plane readers
-------------

Each plane has one reader with two contexts, which matches the two granted
TLPs that a plane may keep per input. A context holds the tag, the cell count,
the descriptor and the metadata of a granted TLP until its last cell has left.
The descriptor and the metadata are fetched from the bank of the tag's parity
and from the bank of its push lane. Each of the four banks serves one reader a
cycle with a rotating priority, fetches for granted TLPs first. A reader asks
for the grant of the cycle directly when nothing older is missing, so the data
of an uncontested fetch arrives in the cycle after the grant, and a reader
that loses asks again. The metadata is first needed with the first cell, so a
granted TLP whose metadata was not fetched ahead asks for it from its context
in the cycle after the grant. This keeps the grant out of the metadata banks'
arbitration and leaves the first cell's timing unchanged.

Each reader also fetches ahead the descriptor and the metadata of the head of
the list its plane granted last. These fetches take only banks that no fetch
for a granted TLP wants, and none is made in a grant cycle, so that the grant,
which arrives late, stays out of the fetch arbitration. When the plane grants that list,
the reader uses what it fetched, including data that arrives in the grant
cycle. A list head changes only with a grant, and every grant ends the fetch
ahead, so comparing the list is exact, and ``a_ahead_same_tag`` checks it
against the tag. A list granted in two consecutive cycles misses the fetch
ahead for the second TLP.

Cells are read through a prefetch buffer of five slots, which is a module of
its own (``ins_ibuf_prefetch``) inside each reader. Once the descriptor of
a context is known, or arrives in this cycle, its cells are given slots in
cell order, up to two a cycle, as slots are free. After a fetch ahead, the
first two cells get their slots in the grant cycle. A slot waits for its read,
is filled when the read data returns, and is sent in order. The two read ports
are driven from registers that hold the two oldest waiting slots. A read that
loses its bank stays in its register and is presented again, while a younger
read that wins fills its own slot, so every granted read is kept. The next
requests are worked out for each of the four outcomes of the bank arbitration
and the read grants only select one. A lost read delays the buffer and never
loses a cell.

The head slot is ``o_plane_cell``, taken straight from the read data in the
cycle it returns. A cell is offered until a cycle in which
``i_plane_cell_ready`` is high, however long that takes. The first cell of a
TLP granted in cycle t is on ``o_plane_cell`` in cycle t+2 when its
descriptor was fetched ahead, and in t+3 at the earliest otherwise.

For a forwarded TLP, each cell is freed when its read is granted. When the
last cell leaves, the tag is freed and the TLP's credits are returned.

For a broadcast copy, when the last cell leaves, the copy count of the TLP's
slot is decremented, with several readers finishing copies of one TLP in the
same cycle counted together. The reader that brings the count to zero frees
the TLP's cells from the descriptor, one a cycle, and returns the credits with
the last one. While a reader is freeing one broadcast TLP, the last cell of
its next broadcast copy is not offered, so that it never has two to free.

Local queues
------------

The posted and the non-posted local queue hold the first-cell address and the
record of each TLP. Each queue keeps a front of four entries in flops and a
RAM of 256 words behind it. A word holds the one or two entries pushed into
the queue in one cycle, so a queue needs one RAM write a cycle and its table
is large enough for a macro. Since every word holds at least one entry, a
queue holds at least 256 TLPs, which the bound of 256 admitted TLPs covers. When a queue's head
register is empty, the buffer reads the first cell of the next TLP through the
local read lane (the posted queue first) and shows it on ``o_local_p`` or
``o_local_np``. A pop in a cycle with the head valid frees the first cell and
returns the TLP's credits. The non-posted queue also takes local completions.

Credits and plane emptiness
---------------------------

Credits are returned as ``{1, data_credits}`` for the VC and class of the
descriptor. The sources are the last read of a forwarded TLP, the last free of
a broadcast TLP and the pop of a local TLP, up to ``2 * NUM_PLANES + 2`` in one
cycle. The credits are summed per VC and class and registered, so
``o_credit_ret`` follows the last cell or the pop by one cycle. Frees are
registered before they reach the cell buffer. Dropped TLPs return nothing.

``o_plane_empty[k]`` is high when every ready list of plane k is empty, no push
for plane k arrives in this cycle, and reader k has no context and no slot in
use. A fetch ahead holds nothing, so it does not count.

Reset
-----

``i_rst_n`` clears every list, FIFO, tag and free list. While it is low, no
cell, descriptor, push or grant is taken, and every valid output is low. A TLP
can be written in the first cycle after reset. RAM contents, link stores and
per-tag records are not reset, because nothing reads them before writing them.
The descriptor, metadata and link tables are not a power of two deep. Their
addresses have the second tag bit cleared when the top one is set, which
changes no tag in the space and keeps an address that is still unknown in
reset inside the table.

Storage
-------

Every table is behind ``ins_ram_sp`` or ``ins_ram_2p``. The macros and bits
below are what the wrappers lay down at full size, counted from the netlist of
``make synth-unit UNIT=ins_ibuf``. Accesses are the most a cycle.

================================ =========== ===== ================ ======= ======== ===================
Table                            Entries     Bits  Banks            Macros  Laid     Accesses
================================ =========== ===== ================ ======= ======== ===================
Cells                            16 x 64     256   per cell bank    16 of   262,144  4 writes, 9 reads
                                                                    64x256
Descriptors (cells, credits,     2 x 192     99    tag parity       12 of   49,152   2 writes (one a
slot)                                                               64x64            bank), 2 reads
Metadata pushed by ``ins_seq``   2 x 384     49    push lane, each  6 of    49,152   2 writes, 2 reads
                                                   for every tag    128x64
Ready-list links                 8 x 384     14,   plane and push   24 of   196,608  2 writes and 1 read
                                             laid  lane, each for   128x64           a plane
                                             47    every tag
Pending queue                    2 x 128     143   slot parity      32 of   47,104   2 writes, 2 reads
                                                                    32x46
Local queues, a word holds the   2 x 256     53    one per queue    4 of    32,768   1 write, 1 read a
entries of one cycle                                                128x64           queue
================================ =========== ===== ================ ======= ======== ===================

The tables outside the cell banks hold 182,400 bits in 78 macros, 374,784
bits laid. Synthesized alone at full size (``make synth-unit UNIT=ins_ibuf``),
the unit meets the 2.5 ns clock with 159.6 ps of setup slack, with 17,422 flop
bits, of which the four plane readers hold 8,244 (5,120 of them the prefetch
slots' cell data). The latest path runs inside a reader's prefetch buffer,
from its head pointer to its slot count. The write lanes reach the
cell banks through one gate from ``i_cell``, and the path that limited the
unit before, from ``i_cell`` through the write placement to a bank address,
is gone. The links are stored 47 bits wide so that each bank takes three
128-word macros instead of twelve 32-word ones, which also lightens the load
on the link read address.

Flops hold the rest:

==================================== ============== =========================
Store                                Flop bits      Accesses
==================================== ============== =========================
Cell free bitmaps and counts         1,024 and 112  4 allocations, 32 frees
Tag bitmap                           384            2 allocations, 4 frees
Link lane bits                       384            2 writes a plane
Ready-list heads, next entries,      2,640
tails
Chain FIFO, 12 x 94                  1,128          2 pushes, 2 pops
Pending queue front, 8 x 143         1,144          2 pushes, 2 pops
Local queue heads                    512 data
Registered frees                     352
==================================== ============== =========================

The free and tag bitmaps and the link lane bits take several writes a cycle,
which no RAM port gives, so they stay in flops. Nothing reads more than one
link of a list in a cycle.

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
a_slot_count, a_alloc_room  The prefetch slots never overflow
a_offer_held                A cell offered while ``i_plane_cell_ready`` is
                            low is offered unchanged in the next cycle
a_one_link_read             One link read a cycle per plane
a_link_read_after_write     No link is read in the cycle it is written
a_fetch_wanted              A list reads a link only when it needs one
a_ahead_same_tag            A grant that uses a fetch ahead names its tag
a_request_waits0/1          A registered read names a waiting slot
a_pop_held                  A cell leaves the prefetch buffer only from a
                            filled or arriving head slot
a_desc_banks_differ         The two descriptor writes of a cycle go to
                            different banks
a_desc_lane1_odd            Lane 1 writes odd tags
a_tag_for_head              The head of the pending queue never waits for a
                            tag
a_slot_free_on_start        A broadcast takes a slot with no copies left
a_copy_count_live           A finished broadcast copy has a count to decrement
a_one_load, a_load_data     One local load at a time, and its data returns
a_ctl_head0/1               The pending queue's head registers match its
                            front
a_ahead_same_head           A fetch ahead of the list shown as target names
                            that list's head
a_head_valid_first          A reader's older context is valid whenever the
                            younger one is
a_grant_index_zero          A free allocation context starts at cell zero
=========================== ==================================================

The cell buffer's own assertions, among them every write finding a bank and
the free count staying at or above the margin, run inside the buffer.

Verification
------------

The unit test in ``dv/units/ibuf`` runs at 16 ports and 4 planes. Its Python
model plays ``ins_rx`` (TLPs of one to nine cells, at most two starts and two
ends a cycle, descriptors zero to two cycles late, the credit budget above),
``ins_seq`` (every enqueue checked field by field against the descriptor,
pushes in random order to random planes), four planes (random grants of
non-empty lists with at most two open grants, random or paused ready) and
``ins_cfg`` (random pops of the local queues). It checks the request registers
in every cycle, that every cell reaches the plane exactly once and in order
with the pushed metadata, that no tag is enqueued again before its copy is
granted, that ``o_plane_empty`` never reads 1 while anything for the plane is
held, and after draining, that the credits returned per VC and class equal
those of every TLP that was not dropped.

======================== ======================================================
Test                     What it drives
======================== ======================================================
``random_traffic``       Every action at random with backpressure, then a drain
``reset_mid_traffic``    A reset with every queue busy, then new traffic from
                         the first cycle after it, then a drain
``near_full``            Planes and local pops stopped until the budget of 764
                         cells is used, then full-rate writes at the budget
``bank_conflicts``       Four cells written every cycle while all four readers
                         read at full rate
``broadcast_and_local``  30% broadcast TLPs, local and UR TLPs with slow pops
``broadcast_flood``      Half broadcasts among one- and two-cell TLPs at full
                         rate with 256 TLPs admitted
``near_full_few_banks``  The budget is filled, then only TLPs held wholly in
                         one bank are granted (banks 0, 5 and 11 in turn) while
                         four cells a cycle are written whenever the budget
                         allows. It checks that the free count never falls
                         below 206 and that every write finds its bank
``reader_supply``        Four writes a cycle while three planes read at full
                         rate, TLPs of one to nine cells. It prints each
                         reader's reads, the reads lost to writes and other
                         readers, and its supply in cells a cycle while its
                         plane has a TLP open, against the 0.84 that a reader
                         needs with three planes
``credit_pause``         Random traffic with each plane's cell ready held low
                         for 20 to 200 cycles at random
``held_link_reads``      One-cell TLPs granted at full rate on two planes, so
                         that links are read in the cycle after their write is
                         held. It counts the links taken from the held write
                         (9 at seed 1) and fails if there are none
``tags_near_full``       The planes stopped while 248 short forwarded TLPs and
                         then eight broadcasts to every other port reach the
                         bound of 256 TLPs. All 368 copies hold tags at once,
                         16 short of 384, and lane 0 falls back to odd tags
                         (52 times at seed 1), then a drain
``broadcast_burst``      96 one-cell broadcasts to every other port, one per
                         posted header credit of both VCs, with the planes
                         stopped until the eight slots hold 120 copies, then a
                         drain. Every copy must be enqueued in order and
                         delivered once, and the tag space must cover the
                         credits and copies
======================== ======================================================

Run them with ``make build/test/ibuf/sim/test_ibuf.ok`` and
``make build/test/ibuf/verilator/test_ibuf.ok``. Each test also fails if the
simulator log reports a failed design assertion. The model accepts a request
that is low for one cycle at a time while its list holds a TLP, and checks
that a shown request always names the list's head. All twelve pass on the
simulator and on Verilator at seed 1. In ``near_full_few_banks`` the fewest
free cells seen was 260, which is 1,024 less the budget of 764, and no write
missed its bank.

``reader_supply`` measured the following at seed 1, with four cells written
in every cycle, which is more than the line rate of 2.53 cells a cycle. Every
reader is above the 0.84 cells a cycle that it needs with three planes:

====== ========= ========= ============ ============ ================
Reader Simulator Reads     Reads lost   Busy cycles  Cells a cycle
====== ========= ========= ============ ============ ================
0      simulator 3,537     1,002        2,932        0.864
1      simulator 3,787     1,185        2,993        0.868
2      simulator 3,925     1,338        2,986        0.866
0      Verilator 3,537     1,002        2,932        0.864
1      Verilator 3,787     1,185        2,993        0.868
2      Verilator 3,925     1,338        2,986        0.866
====== ========= ========= ============ ============ ================

These figures were measured with descriptors at most two cycles late. An
earlier version, with descriptors up to eight cycles late, measured 0.847 to
0.878. With four prefetch slots instead of five the same test measured 0.816 to
0.835, below the figure.

============================================ ======= ===========================
Latency (``random_traffic``, shortest seen)   Cycles  Design value
============================================ ======= ===========================
Descriptor to ``o_enq``                       3       3
Grant to first cell on ``o_plane_cell``       2       2, after a fetch ahead
============================================ ======= ===========================

Known limitations
-----------------

* The storage is over the unit's share of the ingress budget (14,000 flop
  bits, 30 macros of which 16 are the cell banks, 80 kbit outside the cell
  banks). ``make synth-unit UNIT=ins_ibuf`` counts 17,422 flop bits, 94
  macros and 374,784 laid bits outside the cell banks. The metadata and the
  links are kept in one bank per push lane, each sized for every tag, and the
  links once more per plane, because ``ins_seq`` pushes two TLPs a cycle with
  tags of any parity. A table banked by tag parity could then take two writes
  a cycle in one bank for as long as two streams whose tags share a parity
  are pushed together, so a waiting write has no bound. The pending queue
  keeps whole cell lists, because a tag is taken only at enqueue and the
  descriptor is written then. Taking the tag at pairing instead would need
  two descriptor writes a cycle that never wait, so a free tag of each parity
  in every cycle, and the tag table above leaves only 16 of the 384 tags
  spare, too few to keep both parities free whatever order tags are freed in.
* Each broadcast holds the TLPs behind it for one cycle per destination.
  Under a stream of broadcasts the pending queue fills to its bound of 256
  TLPs, and ``ins_rx`` then runs out of credits.
* A grant that finds no fetch ahead for its TLP starts it three cycles after
  the grant instead of two. With two granted TLPs per plane input, a plane
  then carries one-cell TLPs of one port at less than one every two cycles.
* The test runs at one port number and at 16 ports and 4 planes only.
