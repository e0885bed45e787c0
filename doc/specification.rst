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

=========================== ========================================================================
Item                        Value
=========================== ========================================================================
Ports, planes               16 and 4 (4 and 2 for layout and proofs)
Virtual channels            2
Port datapath               1024 bits, two segments of 512 bits
Cell                        256 bits (32 bytes), with metadata beside it
Largest TLP                 4-dword header, 256 bytes and digest, 9 cells
Ingress buffer              1024 cells per port in 16 banks of 64, 206 cells held back as placement margin
Reorder buffer              512 cells per egress in 8 banks, 16-cell floor per source, 256 cells shared, writers wait, no placement margin
Output queue                512 cells per egress in 8 banks, 128 posted, 64 non-posted and 64 completion cells per VC, writers wait, no placement margin
Plane output credits        5 per plane output (``PLANE_CREDITS``)
Buckets                     256, a group of 256 / NUM_PORTS per ingress
Sequence numbers            12 bits per stream, wrapping
=========================== ========================================================================

Data path
---------

Every TLP is stored whole before it moves on, so a malformed TLP never enters a queue. The ingress buffer records the address of every cell of a TLP in its descriptor and hands the TLP to ``ins_seq``, which keeps the virtual output queues, one per stream. Posted TLPs pass non-posted requests and completions there because each class has its own queue, its own reservation accounting and its own output queue.

``ins_seq`` numbers each TLP in its stream in arrival order and records, for a non-posted request or completion, the number of posted TLPs of its domain that arrived before it (its barrier). It asks the egress for space in the reorder buffer, in sequence order per stream. Once space is granted, the balancer binds the TLP to a plane and it waits in a ready FIFO of that plane and egress until the plane connects the two ports. A TLP never crosses more than one plane, but the TLPs of one stream may cross different planes and arrive out of order. The reorder buffer releases them in order again, letting through early only what the ordering rules allow (Relaxed Ordering, and ID-Based Ordering from another requester).

Space is held at every hop before a TLP moves there. Link credits cover the ingress buffer, a reservation covers the reorder buffer, and release checks room in the output queue. Inside the reorder buffer a cell from a plane may wait for a bank in a small skid FIFO per plane. Each plane output holds one credit per entry of that FIFO, and the ingress side sends a cell only against a credit, so a connection through a plane pauses at its input and never loses or interleaves a cell. The cell latency through a plane stays two cycles. Posted space never depends on non-posted or completion traffic draining, and one VC's space never depends on the other's. Reservations are granted in sequence order, so the oldest unreleased TLP of a stream always holds its space and the reorder buffer cannot deadlock.

Storage
-------

Every table with an entry per cell, TLP, tag or slot is held in a RAM wrapper, ``ins_ram_sp`` (one port) or ``ins_ram_2p`` (one read port and one write port). With ``INS_RAM_MACROS`` defined, a table of more than 4,096 bits is tiled onto ASAP7 macros, and a smaller one is built from flops. The one-port wrapper chooses among ``fakeram7_64x256``, ``fakeram7_256x32``, ``fakeram7_256x34``, ``fakeram7_2048x39`` and ``fakeram7_128x64``, the two-port wrapper among ``fakeregfile_128x64``, ``fakeregfile_64x64`` and ``fakeregfile_32x46``. The wrapper takes the kind that lays down the fewest bits, padding included, and among equals the one that needs the fewest macros. Upper address bits select a row of macros, and macros side by side make up the width. Neither wrapper has a write mask. Read data appears in the cycle after the read and holds until the next read. In the two-port wrapper a read and a write of one word in the same cycle return the old word.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Table
     - Where
   * - ``ins_ibuf``
     - Cells, 1,024 x 256 bits
     - 16 single-port banks of 64, one ``fakeram7_64x256`` each
   * - ``ins_ibuf``
     - Descriptors with the address of every cell, 384 tags x 99 bits
     - ``ins_ram_2p`` in two banks by tag parity, six ``fakeregfile_64x64`` each. The two enqueue lanes always write different banks
   * - ``ins_ibuf``
     - Metadata from ``ins_seq``, 384 tags x 49 bits
     - ``ins_ram_2p``, one bank per push lane, each for every tag, three ``fakeregfile_128x64`` each
   * - ``ins_ibuf``
     - Ready-list links, 384 tags x 14 bits
     - ``ins_ram_2p``, one bank per plane and push lane, each for every tag, stored 47 bits wide on three ``fakeregfile_128x64`` each (24 macros)
   * - ``ins_ibuf``
     - Pending queue, 256 x 143 bits with the cell lists
     - ``ins_ram_2p`` in two banks by slot parity, sixteen ``fakeregfile_32x46`` each, eight entries in flops
   * - ``ins_ibuf``
     - Local queues, posted and non-posted
     - One ``ins_ram_2p`` of 256 x 53 bits per queue, two ``fakeregfile_128x64`` each. A word holds the one or two entries pushed into the queue in one cycle, so a queue takes one write a cycle and still holds at least 256 TLPs. The four oldest entries are kept in flops
   * - ``ins_ibuf``
     - Free bitmaps of the cells (1,024) and of the tags (384), link lane bits (384), list heads, chain FIFO (12 x 94)
     - Flops. Outside the cell banks the unit lays 374,784 bits in 78 macros, over this design's share of 80 kbit and 14 macros (Ingress buffer specification, Known limitations)
   * - ``ins_seq``
     - Links in order (successor tag, barrier, exempt bit, 22 bits), links two ahead (tag and cell count, 13 bits) and fields (29 bits), 384 tags each
     - ``ins_ram_2p`` in two banks by tag parity of 192 words, stored 47 bits wide on three ``fakeregfile_64x64`` each. Links in order have one copy, links two ahead and fields one copy per read lane: 10 banks, 30 macros and 122,880 bits a port. Each enqueue writes only the bank of its own tag, which the other lane of its cycle never uses
   * - ``ins_seq``
     - Link slots: a link that can't take its bank, one per NP and CPL stream for links in order (64) and one per parity list of every stream for links two ahead (192)
     - Flops, 6,464 bits. At most one link waits a slot, and its readers compare their address with their own stream's slot only
   * - ``ins_reseq``
     - Cells, 512 x 256 bits
     - ``ins_cellbuf_wait``, 8 single-port banks of 64, one ``fakeram7_64x256`` each
   * - ``ins_reseq``
     - Slot table, 512 x 120 bits: per TLP, the addresses of its first cell and of its other cells but the last (72 bits), IDO, pool and dword count (9 bits), and the link to the next TLP of its list (39 bits). A TLP is called by the address of its last cell
     - ``ins_reseq_ram``, a two-port wrapper with a write mask, one per cell bank, 64 x 120 bits on two ``fakeregfile_64x64`` each, 16 macros and 65,536 bits per egress, one copy. A bank takes one write and one read a cycle
   * - ``ins_reseq``
     - List tails, 128 x 36 bits (a source and VC a word, four kinds under a write mask), banked by plane, since each plane appends only to its own lists
     - ``ins_reseq_ram``, 4 banks of 32 x 36 bits, one ``fakeregfile_32x46`` each. The table is 4,608 bits as a whole, so it is tiled onto macros although each bank is smaller. A bank takes one write and one read a cycle and never waits
   * - ``ins_reseq``
     - List heads (valid bit, slot, and the compared fields: number 6 bits, barrier 8, met 1, RO 1, size 4), skid FIFOs (5 entries of 310 bits per plane), links waiting for their bank (5 per plane), one staged write per bank, copy window
     - Flops
   * - ``ins_tx``
     - Cells, 512 x 256 bits
     - ``ins_cellbuf_wait``, 8 single-port banks of 64, one ``fakeram7_64x256`` each
   * - ``ins_tx``
     - Cell lists, 120 x 92 bits (nine cell addresses, dword count and source port per descriptor place)
     - ``ins_ram_2p`` in two banks by place parity, 60 x 92 bits each on four ``fakeregfile_32x46``, 8 macros and 11,776 bits per egress, one copy. A bank takes one write, one parked write and one read a cycle
   * - ``ins_tx``
     - Descriptor lists (6 x 20), tag copies
     - ``ins_ram_2p``, every bank below 4,096 bits, so built from flops
   * - ``ins_tx``
     - Output window (12 cells), write skid (8 cells), open list stages (6 x 8 x 9 bits), parked lists (2 x 92 bits)
     - Flops
   * - ``ins_mgmt``
     - Error log, 16 x 135 bits
     - Flops, because it takes two writes a cycle

No cycle follows more than one link of a list. The ready lists of the ingress buffer keep their heads in flops and their links in one RAM bank per plane and push lane, with a bit per tag naming the bank of its link. A link write is held a cycle before it reaches its bank, and a link read in that cycle takes the held word. The reorder buffer's lists keep their heads in flops and their tails in a table per plane, and each release lane reads one slot-table word a cycle, which holds the released TLP's cells and the link to its successor. The sequencing unit reads a link only for the streams it has chosen in that cycle. Its requests walk two lists per stream, one per parity of the sequence number, so a stream chosen in two cycles running never reads a link whose address is the data of another read in the same cycle.

Bank placement in the ingress buffer
------------------------------------

The ingress buffer writes every cell in the cycle it arrives, so its writes cannot wait and its accounting holds back a margin. Write lane w takes the bank ranked w by free count, and reads take the banks that are not written. Four writes, eight plane reads and the local read use at most 13 of the 16 banks a cycle.

Let W = 4 writes a cycle, D = 64 cells a bank and B = 16 banks. The ranking used in cycle t is computed from the free counts at the start of cycle t-1. Suppose at least M = (W-1)D + B - W + 2 = 206 cells are free at the start of every cycle. In that ranking, fewer than W banks with two or more free cells would hold at most (W-1)D + (B-W+1) = 205 cells, so the W banks ranked first each have at least two. A bank takes at most one write in cycle t-1, and frees only add cells, so each of them still has a free cell in cycle t, whatever order cells were freed in. The (W-1)D term cannot be avoided, because a caller that frees only cells of W-1 banks can push every free cell into them.

The buffer therefore holds back 206 cells, and 818 remain for credits and for the cells of dropped TLPs. Dropped TLPs are freed up to three cycles after their descriptor, two a cycle and nine cells each, which is 54 cells, so ``ins_rx`` may cover at most 764 cells with its credits, and its credits cover exactly that (Receive unit specification, Flow-control credits).

The argument is checked by the assertions ``a_margin_held`` and ``a_write_finds_bank`` of ``ins_cellbuf`` in every ingress buffer test, by a bounded proof of depth 16 at 4 banks of 4 cells and 2 writes (M = 8 of 16 cells), once with packed placement and once with write lanes fixed to their ranked banks, and by ``test_ibuf.near_full_few_banks``.

Writers that wait
-----------------

The reorder buffer and the output queue store cells in ``ins_cellbuf_wait``, eight single-port banks of 64 x 256 bits with no margin held back. Each bank does one access a cycle. A write is offered and held until it is taken, and it goes to the lowest free word of a bank that has a free cell and that no reader asks for in that cycle, one write per bank. Reads go first, except that a write that has waited two cycles is urgent and takes a bank with a free cell ahead of its readers. Urgent writes are served from a lane priority that rotates every cycle, so while the buffer holds a free cell a write is taken within ``WRITES + 2`` cycles. Among readers of one bank the priority rotates every cycle. Free banks are taken fullest last, by counts two cycles old, which is a preference only. Read data follows one cycle after the grant. ``o_free_cells`` is exact in every cycle, and a freed cell can be written again from the next cycle on.

Because a write waits instead of being lost, neither buffer needs a placement margin. In the reorder buffer a cell that reaches an empty skid FIFO is offered to the cell buffer in the cycle it arrives and enters the FIFO only if no bank takes it, and a cell never passes an older cell of its plane. Every cell in a skid FIFO belongs to a granted TLP, so the cells in the buffer plus those in the skids never exceed 512, and the floors and the shared pool add up to all 512 cells. Whenever a skid holds a cell, the buffer has at least as many free cells as all the skids hold. A skid head becomes urgent after two cycles and is taken within one turn of the urgent lanes, so it waits at most five cycles at full size.

In the output queue, taken cells enter an eight-cell skid and leave it in arrival order, each once it and every older cell have been written. A TLP is appended to its queue when its last cell leaves the skid, so it becomes eligible only when all its cells are written, and TLPs reach their queues in release order whatever write waits. An NP or CPL TLP is tagged, when its first cell is taken, with the number of posted TLPs of its VC taken before it, and leaves only after that many posted TLPs of its VC have left. A completion with RO set is exempt, and posted TLPs never wait. The class caps are taken over all 512 cells, and a queue never takes cells that another needs, so a VC or class without link credits cannot block the others.

Reservations
------------

Every request asks its egress for the cells of one TLP, and the answer comes three cycles after the request. A grant comes from the source's floor if it fits. Otherwise the cells come from the shared pool of S cells (256) under a dynamic threshold per (VC, class): n cells are granted to a (VC, class) that holds h shared cells only if h + n is at most the free shared cells left after the grant. With F free cells that is h + 2n <= F. Each (VC, class) keeps its room, F - h, in one running count, so the check is one add and one compare per candidate. At most two takes from the pool are made a cycle. The candidates are tried round robin over the sources, and the second is checked with the first already taken.

A (VC, class) alone can hold half the pool (128 cells), plus the floors of its sources, which is above the 73 cells that 90% of line rate needs over the 32-cycle reservation round trip. When all six (VC, class) pairs ask at the same rate, each stops once it holds about as many cells as are free, so about S/7 (36) cells stay free. Pairs that fill one after another leave as few as the ceiling of S/64 (4), the least that the rule allows (Reorder buffer specification, Reservations). A (VC, class) whose TLPs never leave (non-posted credits held at zero) holds at most half the pool, so the other classes and the other VC keep the other half between them.

Every source whose shared request is denied, tried or not, joins the waiting set of that (VC, class). While a (VC, class) has no claimant, the next waiting source round robin from the last one appointed becomes its claimant. From its appointment, the cells of the TLP it was denied are kept out of the room of that (VC, class) twice, so any other request of the (VC, class) is granted shared cells only if the claimant's own check still passes after that grant. In the first cycle in which the room covers the claim, the claim is filled: its cells are taken from the pool as the first of that cycle's two takes, whether the claimant asks in that cycle or not, and fills of several (VC, class) pairs are served round robin. The claimant's request is granted from its filled claim, and only for exactly the TLP it was denied, without a take. It is retired by its first request that its floor or its filled claim can take, and a filled claim that its TLP did not use goes back to the pool. The appointment is made from registers. A waiting source whose request of that (VC, class) is decided in the same cycle could be granted in it, so its appointment waits a cycle, and a claim therefore always belongs to a source whose denied TLP is still ungranted. A claim keeps cells out of its own (VC, class) only, so a claimant never holds back another class or VC.

Space goes back to the pool that the grant named (``pool`` in the answer and the cell metadata) when the TLP's last cell has been freed. The shared pool counts it three cycles later and the floor two. The pool is never overcommitted: the shared cells held by the six pairs and their filled claims plus the free cells always equal S, the free count is never negative, and no source holds more than 16 cells of its floor. The assertions ``a_pool_conserved``, ``a_free_not_negative``, ``a_room_matches_pool`` and ``a_floor_limit`` of ``ins_reseq_resv`` check this in every test. The same properties, with the invariants that an induction needs, make up a proof job at 4 ports (``make build/formal/resv.ok``), which has not been decided yet (see the test plan).

After a first deny (the stream had a grant since its last deny), the sequencing unit returns to the denied TLP at once and requests it again with the retry flag, and the TLPs behind it follow one a cycle, as before the deny. The retry leaves the sequencing unit (``o_resv_req``) 2 or 3 cycles after the deny answer arrives. If the retry, or a later request before the next grant, is denied as well, the stream keeps one request outstanding until its next grant and retries after a gap of 2, 4 and then 8 ticks of 4 cycles, 5 to 32 cycles, with each stream on its own phase of the tick. A stream with one request outstanding may choose its next request in the cycle before that answer is due. It is sent in the cycle of the answer and dropped if the answer is a deny. The gap is not part of the reservation protocol.

The sequencing unit walks the requests of each stream on two lists, one per parity of the sequence number. Every TLP is linked behind the TLP two numbers before it, and each stream keeps a tail and a request pointer per parity. Sending TLP r reads the link that gives r + 2, and the pointer of that list takes it a cycle before the list's next turn, so a stream still sends one request a cycle. Go-back after a deny restores both lists, the denied TLP from its own request and the TLP after it from the oldest request of the stream still in flight, or from the pointer of its list when none is.

Release and the output queue
----------------------------

Release checks room in the output queue. The room counts cells, and the reorder buffer never holds more than ``COPY_FLIGHT_TLPS`` (12) released TLPs whose first cell has not yet reached the output queue. The output queue therefore reports its whole cell room while 12 or more of its 16 descriptors per queue are free, and caps the room at its free descriptors below that, so its descriptor lists never overflow. Release takes two overlapping stages, a commit of the next TLP per (VC, class) queue and the release itself, so a queue can release a TLP every cycle. The stages are described in the egress reorder buffer document.

A queue that releases its commit while no other TLP of that queue is eligible takes the successor of the released TLP in its list in the next cycle, straight from the link that the release read, and can release it in the cycle after. This chained commit skips the eligibility stage, so it is checked a cycle after it is taken. It must carry the next number of its stream and, for NP and CPL, a barrier met at arrival or RO set on a completion. A commit that fails the check is dropped, and the queue chooses through the eligibility stage in that cycle. The commit stage compares every list head with the next number of its stream and with the two numbers after it, a cycle ahead. While a commit may leave, the stream's next TLP is therefore found in any other list, whether the number moved by one in the last cycle or not. One list therefore releases a TLP every second cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Stream
     - Release rate
     - Measured by
   * - One stream, 1-cell writes, one plane (one list)
     - 0.50 TLPs a cycle
     - ``test_reseq_order.test_one_list_rate``
   * - One stream, 1-cell writes, spread over four planes
     - 1.00 TLPs a cycle
     - ``test_reseq_order.test_four_plane_rate``

On the upstream port the output queue drops each forwarded PME_TO_Ack as it reaches the head of its posted queue, without taking credits or counting it as a drop, and marks its source port as having answered. A round opens when the upstream port receives PME_Turn_Off, and its members are the downstream ports of that broadcast whose links are up (interface specification, power management). When every member has answered, or the last member that had not answered goes down, it sends one PME_TO_Ack of its own through the local posted slot at the next TLP boundary, on the VC of TC 0, and clears the marks. A fall of the upstream link clears the marks and a pending acknowledgement. Because each forwarded acknowledgement leaves the posted queue only after every earlier posted TLP of its VC, the switch's PME_TO_Ack follows every write and PM_PME message that the downstream ports received before their own PME_TO_Ack (PCI Express Base Specification, PME synchronization in the power management chapter). Assert_INTx and Deassert_INTx messages update a wire per source port and pin as they reach the head of the posted queue, and one is sent only when it changes the collapsed wire, otherwise it is dropped in the same way.

Plane output credits
--------------------

Every plane output starts with ``PLANE_CREDITS`` (5) credits after reset, one per entry of the reorder buffer's skid FIFO for that plane. The plane spends one credit for each cell that it takes at an input for that output, and an input's ``o_cell_ready`` is high only while its output holds a credit. A connection without credits pauses at the plane input and its cells wait in the ingress buffer. A connection leaves both grant queues only when its last cell is taken, so a pair matched ahead takes over the input or output only then, and two TLPs never interleave on one output.

The credit round trip is 4 cycles when banks are free. A cell taken at the plane input in cycle t is on the plane output in t+2, and the cell buffer takes it in that cycle straight from the plane output while the skid FIFO is empty. The reorder buffer pulses the credit in t+3 from a register, and the plane's counter holds it in t+4, when it can be spent again. Four credits therefore carry a cell a cycle, and the fifth lets a cell wait one cycle for a bank without a gap on the connection.

Plane wait bound
----------------

Each plane matches inputs to outputs with a two-iteration round-robin matcher, pipelined over two stages, and a request is granted two cycles after the plane sees it at the earliest. A request that has waited ``AGE_LIMIT`` (63) cycles is aged, and aged pairs are served in frames in which they take claims on their input and output, several at a time. The matcher, the frames and the argument for the bound are given in the crossbar plane document, sections Matcher and Starvation bound.

A connection lasts a whole TLP. An input takes its TLPs in grant order, because the ingress reader streams them in that order. An output holds at most two granted TLPs. It takes them in grant order, except that when its older TLP has not started, its input is busy with another TLP, and the input of the younger TLP waits for this output, the output takes the younger one first. The swap is made from registers and the connection starts in the next cycle. A TLP that has sent a cell is never overtaken, and no swap is made while any claim of the plane is held.

The bound uses these terms:

======== ===================================================================================================
Term     Meaning
======== ===================================================================================================
N        Number of ports (16)
L        Largest TLP in cells (9)
A        Age limit, 63 cycles
R        Longest interval between two cells of a connection that has not yet sent its last cell. R is 1 when outputs hold credits and readers leave no gaps. With paused connections it is one plus the longest wait of a skid cell for a bank, plus the longest gap that an ingress reader leaves.
D        Longest time a claim is held, 2NLR + 3
F        Longest frame, (2N - 1)D + 3N\ :sup:`2`
W        Longest wait of a TLP at the head of its ready FIFO, A + 2F + 2
======== ===================================================================================================

===== ========= ========= ========= =========
Ports D (R = 1) F (R = 1) W (R = 1) W (R = 3)
===== ========= ========= ========= =========
4     75        573       1,211     3,227
16    291       9,789     19,643    55,355
===== ========= ========= ========= =========

A TLP with k TLPs ahead of it in its ready FIFO waits at most (k + 1)W, because the age of a pair starts again with each grant. The four planes are independent and a TLP crosses exactly one, so the bound holds per plane, and a disabled plane only removes ports from the matching of the others. The earlier rule of a single claim per plane gave 63 + N\ :sup:`2`\ D, 74,559 cycles at 16 ports with R = 1.

The output swap leaves the bound unchanged. Let c be the first cycle in which a claim is held. A TLP that a swap put ahead of an older one before c was granted before c. So at every cycle after c, the oldest TLP granted before c and not yet finished is either connected, or waits behind one such TLP, which is connected because its input waits for this output. In both cases a TLP granted before c sends a cell at least every R cycles. At most 2N TLPs of at most L cells were granted before c, so all of them have left by c + 2NLR, as before, and D, F and W keep the values above. This argument is written only. The bounded hold proofs pass with the swap in the design.

What is proven: the claim rules for all depths at 4 ports (``make formal``, task ``claim`` of ``dv/formal/plane/plane.sby``), and the hold bound D to depth 24 at 2 and 4 ports with TLPs of at most 2 cells and R = 1 (tasks ``hold`` and ``hold4``). At 4 ports that depth follows no claim over its whole bound of 19 cycles. The frame bound F and the wait bound W follow from those properties by the written argument only, and no figure for R at full size has been derived, because the gaps of an ingress reader have no stated bound.

Exit bound
----------

The interface specification allows every accepted TLP 20,000 cycles to leave, plus the time during which its egress link withholds the credits it needs. The testbench checks that limit on every TLP and on every completion the switch generates. It is not proven, and the bounds derived so far are too large to prove it, for the reasons below.

A TLP leaves its egress within

    T_exit = T_rx + T_resv + T_bind + (K + 1) x W(R) + L x R + T_release + T_copy + T_tx

cycles, plus the time during which its egress link withholds credits.

=========== ==================================================================== ======================================================================
Term        Meaning                                                              Status
=========== ==================================================================== ======================================================================
T_rx        Last beat in to the descriptor in the ingress buffer                 Fixed by the receive pipeline
T_resv      First reservation request to its grant, retries included             T_rel + T_try + N x U + 2N - 1, given C1 to C6 (see below)
T_bind      Grant to the push into the ready FIFO                                Fixed, 3 cycles
K           TLPs ahead of it in its (ingress, plane, egress) ready FIFO          Limited by the space one ingress can hold reserved at one egress. No figure derived
W(R)        Plane wait at the head of the ready FIFO                             Argued, partly proven at small size (Plane wait bound)
L x R       Its own cells through the plane                                      Follows from R, which has no derived figure
T_release   Last cell written to release, under the release rules and the        Assumed finite in the argument for T_resv. No figure derived
            output queue's room
T_copy      Copy into the output queue, bank waits included                      Bounded by the urgent-write rule. No total derived
T_tx        Output queue to the link while the link returns credits              No figure derived
=========== ==================================================================== ======================================================================

With R = 1 at 16 ports, W alone is 19,643 cycles, so the 20,000-cycle limit would hold only if every other term, and W times K, fitted in the remaining 357 cycles. That is not the case for K > 0. Keeping a pair aged while its ready FIFO stays non-empty would make the factor about (K + 1)F instead of (K + 1)W, but it is not built.

The wait for a reservation is argued as follows. After a deny, a stream returns to the denied TLP and requests it again at once, with the TLPs behind it. If that retry is denied as well, the stream keeps one request outstanding until its next grant and retries after a gap of 2, 4 and then 8 ticks of 4 cycles, 5 to 32 cycles, with each stream on its own phase of the tick. Let H be the oldest ungranted TLP of a stream, T_rel the longest time from the grant of a TLP at its egress to the return of its cells, and T_try the longest time between two tries of H:

=========== ========== ==============================================================================================================
Figure      Value      Why
=========== ========== ==============================================================================================================
G           32 cycles  Longest retry gap, 8 ticks of 4 cycles
P           96 cycles  Longest wait of a ready stream for a pick: its egress is chosen within 16 cycles, and the stream within 6 choices of its egress
T_ans       4 cycles   Request register plus ``RESV_LATENCY`` (3)
T_try       133 cycles G + P + T_ans + 1
=========== ========== ==============================================================================================================

The argument needs six conditions on the reorder buffer:

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Name
     - Condition
     - Present design
   * - C1
     - Every TLP granted at an egress returns its cells within T_rel of its grant.
     - Holds by the release rules, while the egress link returns credits. T_rel is bounded below (T_rel at full size), with two terms not derived.
   * - C2
     - Each source has 16 cells at each egress that only its own grants take.
     - Holds.
   * - C3
     - A request less than 64 past its stream's next number to release is not denied for the window.
     - Holds.
   * - C4
     - No other request of the claimant's (VC, class) takes room that its claim needs, a filled claim stays filled until its claimant is granted, and the claimant is granted at its first try after the fill.
     - Holds. The claim is kept out of the room of its (VC, class) twice from the appointment, every other shared grant of that (VC, class) must leave the room at zero or more, which is the claimant's own check, and the fill takes the claim's cells from the pool. A claimant's request is granted from its filled claim without a take.
   * - C5
     - A source denied for shared space that tries at least every T_try becomes the claimant within N - 1 tenures of its (VC, class).
     - Holds. Claimants of a (VC, class) are appointed round robin over the sources denied shared space in it, which stay in the waiting set until appointed or granted.
   * - C6
     - An open claim that is not filled finds the room of its (VC, class) covering it at least once in every 2 T_rel cycles.
     - Holds given C1, by the argument below, which needs S >= 12L. That holds with S = 256 and L = 9.

C6 is argued as follows. Suppose that the claim of (v, c) for n cells is not covered from t to t + 2 T_rel. No shared grant of (v, c) is made in that time, because each needs a room of 2n' or more and would leave the claim covered. By C1 every cell that (v, c) held at t has returned by t + T_rel, and its room is then F - 2n, so F < 2n <= 2L from t + T_rel on. Every take made after t + T_rel leaves its (VC, class) holding no more than the free cells, so fewer than 2L, and a (VC, class) only loses cells between its takes. By t + 2 T_rel every cell taken before t + T_rel has returned, so the other five pairs hold fewer than 5 x 2L cells and F > S - 10L >= 2L, which contradicts F < 2L.

Let H be the oldest ungranted TLP of stream S (source s, VC v, class c), first requested at t0, and let a tenure be the time from a claimant's appointment to its retirement.

1. By C1 and C3, every earlier TLP of S has returned its space by t0 + T_rel, so no try of H after that is a window deny. A deny puts the deny state of S on H, and the next try is the retry of H, so every later try of H is checked for space. Within one more T_try, H is granted or its shared candidate is denied, and s joins the waiting set of (v, c).
2. A claim is filled within 6(2 T_rel + 1) cycles of its appointment. By C6 it is covered at least once in every 2 T_rel cycles, and it is filled in that cycle unless the fill of another (VC, class) is served instead. Fills are served round robin from the last one served, so each such loss is to a different one of the five other pairs, and the sixth time the claim is covered it is filled. The claimant then tries within T_try and is granted (C4). A tenure therefore lasts at most U = 12 T_rel + T_try + 6 cycles.
3. The next claimant is appointed in the cycle after a retirement, from registers, so tenures follow each other with one cycle between them, plus one cycle when the next source has a request decided in that cycle. A request that follows a deny of its stream is always denied by the deny state, so that wait is never longer.
4. When s joins the waiting set, the round-robin pointer is past the current claimant, so at most N - 1 tenures end before s is appointed. s then holds the claim until H is granted, at most U.

Adding the steps gives

    T_resv <= (T_rel + T_try) + (N - 1)(U + 2) + 1 + U = T_rel + T_try + N x U + 2N - 1

which is 193 T_rel + 2,388 cycles at 16 ports with T_try = 133 cycles. The wait for a reservation is therefore bounded once T_rel is. The factor of T_rel comes from the case in which other (VC, class) pairs keep the pool nearly full for long. When the pool has room, a claim is filled as soon as its own (VC, class) has returned the cells it held, and a tenure is closer to T_rel + T_try. ``test_reseq_resv.test_large_write_wait_bounded`` and ``test_reseq_resv.test_claimants_among_small_requests`` check measured worst waits against this formula, with T_rel and T_try taken from the same run. Retries that wait for the space to free, rather than for a timed gap, would need the answer to say why a request was denied and the egress to report when floor, pool or window space frees. That is not built.

T_rel at full size
~~~~~~~~~~~~~~~~~~

A TLP granted at its egress in cycle g returns its cells within

    T_rel <= T_ans' + T_bind + (K_max + 1) x W(R) + L x R + T_plane + T_write + T_release + T_copy + T_ret

cycles, counting no time during which its egress link withholds credits:

=========== ============================ ===========================================================================================================
Term        Value at 16 ports            Why
=========== ============================ ===========================================================================================================
T_ans'      1 cycle                      The answer is registered once after the decision.
T_bind      3 cycles                     Fixed, grant to the push into the ready FIFO.
K_max       267 TLPs                     The TLPs ahead of it on its (ingress, plane, egress) path are reserved at the same egress by the same ingress. That ingress holds at most its 16 floor cells and, with all six (VC, class) pairs holding, S - S/64 = 252 shared cells, each TLP taking at least one cell, so at most 268 TLPs including this one.
W(R)        19,643 cycles at R = 1       Plane wait bound, argued and partly proven at small size.
L x R       9 cycles at R = 1            Its own cells through the plane.
T_plane     3 cycles                     Fixed plane latency of a cell.
T_write     3 cycles                     Skid and cell buffer write, with the urgent-write rule.
T_release   at most 64 x T_room          Every earlier TLP of its stream, and every posted TLP ahead of its barrier, was granted before it and is written by g + T_ans' + T_bind + (K_max + 1) W(R) + L R + T_plane + T_write, by the same terms. The release arbiter of its ``ins_tx`` (VC, class) queue then commits round robin over at most N x NUM_PLANES = 64 list heads and holds each commit until the queue has room for it. T_room, the time in which ``ins_tx`` frees room for a 9-cell TLP in that queue while the link returns credits, depends on the VC weights and the local queues and is not derived.
T_copy      not derived                  At most 12 released TLPs wait for the copy, which moves up to four cells a cycle. Bank waits are bounded by the urgent-write rule.
T_ret       3 cycles                     From the last cell taken by ``ins_tx`` to the shared count.
=========== ============================ ===========================================================================================================

With R = 1 the sum is T_rel <= 268 x 19,643 + 22 + T_release + T_copy = 5,264,346 + T_release + T_copy cycles, so T_rel is at least about 5.26 million cycles before its two underived terms. T_resv is then at most 193 T_rel + 2,388, about 1.016 x 10^9 cycles plus 193 (T_release + T_copy). The plane wait W times K_max dominates both, and both are far above the interface's 20,000 cycles.

Of these steps, T_ans', T_bind, T_plane and T_ret are fixed by the pipelines. K_max follows from the reservation accounting, whose pool and floor counts are checked by the bounded pool proof (``dv/formal/resv``) and by assertions in every test, and from the free-cell bound of the dynamic threshold, which is derived in the reorder buffer document and reached exactly by ``test_reseq_resv.test_six_pools_filled_in_turn``. W(R) and the frame argument are written, with the hold bound proven at small size only (Plane wait bound). T_release is argued from the release rules and the commit rule, and T_room and T_copy have no figure. R = 1 holds only when no skid cell waits for a bank and no ingress reader leaves a gap. None of the steps is proven at full size.

Reset
-----

The core reset pin ``i_rst_n`` is registered once in ``ins_switch`` and fans out from there through a registered tree. The first level has a register for each port's column of five units, one for each plane and one for the shared units. Below it every unit instance has a chain of its own, ``RST_TREE_CYCLES`` - 1 registers long, whose last register drives the unit's ``i_rst_n``. Every path from the pin to a unit holds ``RST_TREE_CYCLES`` + 1 registers, so all units leave reset together. If edge e is the first edge that samples the pin high, every unit is still reset at edge e + ``RST_TREE_CYCLES`` and runs from the edge after. A unit's synchronous reset starts at a register and has a whole cycle to reach its flops, however many there are. The tree's registers carry the ``keep`` attribute, so that synthesis does not join the copies of one level and each can be placed beside the unit it drives.

Every register of the tree also takes the pin, so the whole tree clears at the first edge that samples the pin low, and every unit is in reset from the next edge on. The pin reaches only these registers, a few hundred at full size, and the gates below, whose outputs enter ``ins_rx``, ``ins_tx`` and ``ins_mgmt`` like any port input. Only the release is delayed, and no reset path from the pin limits the clock.

``ins_switch`` holds the core at its ports from the first edge that samples the pin low until the last unit has left reset. A delay line of ``RST_TREE_CYCLES`` + 1 registers beside the tree gives the release, and the core is held while the pin or any register of that line is low. While it is held:

============================================ ========================================================
Signal                                       Value
============================================ ========================================================
``i_rx_valid`` into ``ins_rx``               low, so no beat enters
``o_tx_valid``                               low
``i_tx_ready`` into ``ins_tx``               low, so no beat counts as sent while it is hidden
``o_hot_reset`` on downstream and            high
inter-switch ports
Statistics and peer notice events into       zero, so nothing is counted
``ins_mgmt``
============================================ ========================================================

The units run for one cycle behind these gates before their reset arrives, and what they do in it is discarded by the reset. The paths from the pin to ``o_tx_valid`` and ``o_hot_reset`` run from an input to an output through two gates, within the input and output delays of the constraints. The management reset ``i_mgmt_rst_n`` drives ``ins_mgmt`` directly, because ``o_pready`` must be low from the first edge that samples it low.

The tree's registers have no initial value. Their power-up state lasts only until the first edge that samples the pin low, because every stage also takes the pin. The units' concurrent assertions are enabled by their reset inputs, so the top-level testbench turns assertions off until its third clock edge, by which the tree is cleared.

Concurrent assertions in ``ins_switch`` check that the delay line shifts the pin and clears on a low pin, that every unit's reset equals its last register, and the port values while the core is held and at the first edge after the release. They compare registers with registers, so a testbench that changes the pin at a clock edge can't make them disagree with the design.

Internal interfaces
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Interface
     - Contract
   * - Receive unit to ingress buffer
     - A TLP's cells are on ``o_cell`` from 3 cycles after its first beat, and its descriptor follows its last cell by 0 to 8 cycles (4 cycles after the beat for a TLP that ends in its first beat, and 1 cycle after its last cell unless that cell waited in the carry register).
   * - Receive unit at a downstream link fall
     - ``ins_rx`` hands the ingress buffer four one-cell Deassert_INTx TLPs, one descriptor each, behind the port's last TLP, in the three cycles after the fall. They are posted TLPs to the upstream port in the VC that TC 0 maps to (``ACT_DROP`` when the upstream link is down), and their credits return like any other TLP's. They were charged to the posted header credits at the fall, so at most four cells more than the posted budget of that VC can be held at once, within the 764 cells that the ingress buffer allows ``ins_rx`` to cover.
   * - Bridges and generated TLPs
     - ``ins_cfg`` does not gather or send PME_TO_Ack. A PME_TO_Ack that reaches a local queue is dropped. The upstream ``ins_tx`` gathers the forwarded ones and sends the switch's own (see Release and the output queue).
   * - Plane to reorder buffer
     - A cell taken at a plane input in cycle t appears on the plane output in t+2. No cell appears that was not taken, and the plane never stalls a cell. A cell that reaches a plane output while its skid FIFO is empty is offered to the cell buffer in the same cycle. The reorder buffer pulses ``o_plane_credit[k]`` for one cycle for each cell of plane k that the cell buffer takes, one cycle after it is taken, whether from the skid FIFO or straight from the plane output. A credit pulse in cycle t raises the plane's counter seen in t+1, with no bypass in the same cycle, and ``o_cell_ready`` depends only on the registered counter and the connection state.
   * - Reorder buffer to output queue
     - The reorder buffer offers up to four cells a cycle, lane 0 first. ``ins_tx`` drives ``o_cell_ready`` from a register. It is low during the core reset and in the first cycle after it, and high whenever the output queue's write skid has room for four cells. In a cycle in which it is high, ``ins_tx`` takes every valid cell offered. In a cycle in which it is low it takes none, and the same cells stay on offer in the next cycle, possibly with more behind them.
   * - Reorder buffer to output queue, order
     - The cells of one TLP come in order. The first cells of TLPs come in release order, lower lane first within a cycle, and the posted tags are taken from this order. The TLPs of one (VC, class) queue do not interleave their cells, while TLPs of different queues may (``a_queue_contiguous``). A queue is never sent more cells than the room it reported, less the cells sent to it since. At most ``COPY_FLIGHT_TLPS`` (12) released TLPs are waiting at any time for their first cell to be handed to the output queue.
   * - Output queue room and depth
     - ``o_room[vc][cls]`` is the cap of the queue less the cells it holds, skid included. While fewer than ``COPY_FLIGHT_TLPS`` (12) of its 16 descriptors are free, it is never more than the free descriptors, which are counted from a TLP's first cell. ``o_depth[vc]`` includes the cells in the skid.
   * - Sequencing unit to ingress buffer
     - ``ins_seq`` pushes a bound TLP to ``ins_ibuf`` in the cycle in which ``ins_bal`` answers its lookup, on the same lane, and raises ``o_bind_pending`` for that plane in that cycle. Every TLP is decoded one cycle after its enqueue, from a register. An idle TLP reaches the reservation request 2 cycles after its enqueue and the ready push 8 cycles after it. A TLP that is not sent in the cycle after its enqueue (its stream has other TLPs to request, two TLPs of its stream arrive in one cycle, or both request lanes or its egress are taken) is chosen from the next cycle on and reaches the request 4 or more cycles after its enqueue. A grant is looked up on ``o_bal_req`` in the cycle after it arrives, and lookups and pushes fill lane 0 first.
   * - Ingress buffer ready lists
     - A push in cycle t shows on ``o_plane_req`` in t+1. A list keeps its head and the entry behind it in flops, so after a grant the next head shows in the following cycle. While a list holds a TLP its request is low for at most one cycle at a time, which happens when it is granted again before the link behind the new head has been read. A plane's lists make one link read a cycle.
   * - Ingress buffer to plane
     - A grant is followed by the first cell on ``o_plane_cell`` after at least 2 cycles when the reader fetched the TLP's descriptor ahead, and 3 otherwise. ``o_plane_cell`` holds its cell unchanged while ``i_plane_cell_ready`` is low, for any number of cycles, and a cell is taken only in a cycle with ready high. A descriptor reaches ``o_enq`` 3 cycles after it arrives, and ``o_credit_ret`` follows the cycle in which a TLP's last cell leaves (or its local pop) by one cycle.

Units
-----

================================ ====================================
Unit                             Document
================================ ====================================
``ins_rx``                       ``doc/units/ins_rx.rst``
``ins_ibuf``                     ``doc/units/ins_ibuf.rst``
``ins_cellbuf``                  ``doc/units/ins_cellbuf.rst``
``ins_ram_sp``, ``ins_ram_2p``   ``doc/units/ins_ram.rst``
``ins_cellbuf_wait``             ``doc/units/ins_ram.rst``
``ins_seq``                      ``doc/units/ins_seq.rst``
``ins_bal``                      ``doc/units/ins_bal.rst``
``ins_plane``                    ``doc/units/ins_plane.rst``
``ins_reseq``                    ``doc/units/ins_reseq.rst``
``ins_tx``                       ``doc/units/ins_tx.rst``
``ins_cfg``                      ``doc/units/ins_cfg.rst``
``ins_cong``                     ``doc/units/ins_cong.rst``
``ins_mgmt``                     ``doc/units/ins_mgmt.rst``
================================ ====================================

The reservation and release protocol was model-checked before its RTL was written. The models, what they leave out and what they found are described in ``doc/ordering_model.rst``.
