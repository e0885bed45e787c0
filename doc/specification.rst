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
Plane output credits        8 per plane output (``PLANE_CREDITS``)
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
     - Descriptors with the address of every cell, metadata from ``ins_seq``, ready-list links, pending queue, local queues
     - ``ins_ram_2p``. Descriptors in two banks by tag parity, metadata in two banks by push lane, links in one bank per plane and push lane, about 370 Kbit a port
   * - ``ins_seq``
     - Links (successor tag, cell count, barrier) and fields (bucket, RO, IDO, dword count, barrier) per tag
     - ``ins_ram_2p``, one copy per enqueue lane, each replicated per read port: 8 tables of 1,024 x 28 bits and 4 of 1,024 x 29 bits, 348,160 bits a port
   * - ``ins_seq``
     - Copy that holds each tag's link, 1,024 bits
     - Flops, because it takes two writes and four reads a cycle at any tags
   * - ``ins_reseq``
     - Cells, 512 x 256 bits
     - ``ins_cellbuf_wait``, 8 single-port banks of 64, one ``fakeram7_64x256`` each
   * - ``ins_reseq``
     - Descriptors (512 x 121 bits) and links (512 x 39 bits)
     - ``ins_ram_2p``, one per plane and release lane, 16 RAMs and about 650 Kbit per egress
   * - ``ins_reseq``
     - List heads and tails, skid FIFOs (8 x 307 bits per plane)
     - Flops
   * - ``ins_tx``
     - Cells, 512 x 256 bits
     - ``ins_cellbuf_wait``, 8 single-port banks of 64, one ``fakeram7_64x256`` each
   * - ``ins_tx``
     - Address rings (512 x 9 bits), descriptor lists (6 x 16 x 35 bits), tag copies
     - ``ins_ram_2p``, every bank below 4,096 bits, so built from flops
   * - ``ins_tx``
     - Output window (16 cells) and write skid (8 cells)
     - Flops
   * - ``ins_mgmt``
     - Error log, 16 x 135 bits
     - Flops, because it takes two writes a cycle

No cycle follows more than one link of a list. The ready lists of the ingress buffer keep their heads in flops and their links in one RAM bank per plane and push lane, with a bit per tag naming the bank of its link. The reorder buffer's lists keep their heads and tails in flops, and the sequencing unit reads a link only for the streams it has chosen in that cycle.

Bank placement in the ingress buffer
------------------------------------

The ingress buffer writes every cell in the cycle it arrives, so its writes cannot wait and its accounting holds back a margin. Write lane w takes the bank ranked w by free count, and reads take the banks that are not written. Four writes, eight plane reads and the local read use at most 13 of the 16 banks a cycle.

Let W = 4 writes a cycle, D = 64 cells a bank and B = 16 banks. The ranking used in cycle t is computed from the free counts at the start of cycle t-1. Suppose at least M = (W-1)D + B - W + 2 = 206 cells are free at the start of every cycle. In that ranking, fewer than W banks with two or more free cells would hold at most (W-1)D + (B-W+1) = 205 cells, so the W banks ranked first each have at least two. A bank takes at most one write in cycle t-1, and frees only add cells, so each of them still has a free cell in cycle t, whatever order cells were freed in. The (W-1)D term cannot be avoided, because a caller that frees only cells of W-1 banks can push every free cell into them.

The buffer therefore holds back 206 cells, and 818 remain for credits and for the cells of dropped TLPs. Dropped TLPs are freed up to three cycles after their descriptor, two a cycle and nine cells each, which is 54 cells, so ``ins_rx`` may cover at most 764 cells with its credits. Its present budget of 598 cells stays within that.

The argument is checked by the assertions ``a_margin_held`` and ``a_write_finds_bank`` of ``ins_cellbuf`` in every ingress buffer test, by a bounded proof of depth 16 at 4 banks of 4 cells and 2 writes (M = 8 of 16 cells), once with packed placement and once with write lanes fixed to their ranked banks, and by ``test_ibuf.near_full_few_banks``.

Writers that wait
-----------------

The reorder buffer and the output queue store cells in ``ins_cellbuf_wait``, eight single-port banks of 64 x 256 bits with no margin held back. Each bank does one access a cycle. A write is offered and held until it is taken, and it goes to the lowest free word of a bank that has a free cell and that no reader asks for in that cycle, one write per bank. Reads go first, except that a write that has waited two cycles is urgent and takes a bank with a free cell ahead of its readers. Urgent writes are served from a lane priority that rotates every cycle, so while the buffer holds a free cell a write is taken within ``WRITES + 2`` cycles. Among readers of one bank the priority rotates every cycle. Free banks are taken fullest last, by counts two cycles old, which is a preference only. Read data follows one cycle after the grant. ``o_free_cells`` is exact in every cycle, and a freed cell can be written again from the next cycle on.

Because a write waits instead of being lost, neither buffer needs a placement margin. In the reorder buffer every cell in a skid FIFO belongs to a granted TLP, so the cells in the buffer plus those in the skids never exceed 512, and the floors and the shared pool add up to all 512 cells. Whenever a skid holds a cell, the buffer has at least as many free cells as all the skids hold. A skid head becomes urgent after two cycles and is taken within one turn of the urgent lanes, so it waits at most five cycles at full size.

In the output queue, taken cells enter an eight-cell skid and leave it in arrival order, each once it and every older cell have been written. A TLP is appended to its queue when its last cell leaves the skid, so it becomes eligible only when all its cells are written, and TLPs reach their queues in release order whatever write waits. An NP or CPL TLP is tagged, when its first cell is taken, with the number of posted TLPs of its VC taken before it, and leaves only after that many posted TLPs of its VC have left. A completion with RO set is exempt, and posted TLPs never wait. The class caps are taken over all 512 cells, and a queue never takes cells that another needs, so a VC or class without link credits cannot block the others.

Plane output credits
--------------------

Every plane output starts with ``PLANE_CREDITS`` (8) credits after reset, one per entry of the reorder buffer's skid FIFO for that plane. The plane spends one credit for each cell that it takes at an input for that output, and an input's ``o_cell_ready`` is high only while its output holds a credit. A connection without credits pauses at the plane input and its cells wait in the ingress buffer. A connection leaves both grant queues only when its last cell is taken, so a pair matched ahead takes over the input or output only then, and two TLPs never interleave on one output.

The credit round trip is 5 cycles when banks are free. A cell taken at the plane input in cycle t is on the plane output in t+2 and written into the skid at the end of that cycle. It is offered to the cell buffer in t+3 and taken there, the reorder buffer pulses the credit in t+4 from a register, and the plane's counter holds it in t+5, when it can be spent again. Five credits keep a connection at one cell a cycle, and the other three cover further register stages on the credit path.

The plane grants every TLP at the head of its ready FIFO within 63 + N × N × D(R) cycles, with D(R) = 2 × N × 9 × R + 3, where N is the number of ports and R the longest interval between two credit returns of an output whose skid holds a cell. R is one plus the longest wait of a skid cell for a bank. With R = 1 the bound is 74,559 cycles at 16 ports, more than the 20,000 cycles that the interface specification allows a TLP, so that limit is met in every test but not proven. A sequencing-unit stream that was denied space waits 9 to 64 cycles before it retries, and the exit bound must add that wait as well.

Internal interfaces
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Interface
     - Contract
   * - Plane to reorder buffer
     - A cell taken at a plane input in cycle t appears on the plane output in t+2. No cell appears that was not taken, and the plane never stalls a cell. The reorder buffer pulses ``o_plane_credit[k]`` for one cycle for each cell of plane k that leaves its skid FIFO, one cycle after the cell leaves. A credit pulse in cycle t raises the plane's counter seen in t+1, with no bypass in the same cycle, and ``o_cell_ready`` depends only on the registered counter and the connection state.
   * - Reorder buffer to output queue
     - The reorder buffer offers up to four cells a cycle, lane 0 first. ``ins_tx`` drives ``o_cell_ready`` from a register. It is low during the core reset and in the first cycle after it, and high whenever the output queue's write skid has room for four cells. In a cycle in which it is high, ``ins_tx`` takes every valid cell offered. In a cycle in which it is low it takes none, and the same cells stay on offer in the next cycle, possibly with more behind them.
   * - Reorder buffer to output queue, order
     - The cells of one TLP come in order. The first cells of TLPs come in release order, lower lane first within a cycle, and the posted tags are taken from this order. The TLPs of one (VC, class) queue do not interleave their cells, while TLPs of different queues may (``a_queue_contiguous``). A queue is never sent more cells than the room it reported, less the cells sent to it since.
   * - Output queue room and depth
     - ``o_room[vc][cls]`` is the cap of the queue less the cells it holds, skid included, and never more than its free descriptors (16 per queue, counted from a TLP's first cell). ``o_depth[vc]`` includes the cells in the skid.
   * - Sequencing unit to ingress buffer
     - ``ins_seq`` pushes a bound TLP to ``ins_ibuf`` in the cycle in which ``ins_bal`` answers its lookup, on the same lane, and raises ``o_bind_pending`` for that plane in that cycle. An idle TLP reaches the reservation request 2 cycles after its enqueue and the ready push 9 cycles after it.
   * - Ingress buffer ready lists
     - A push in cycle t shows on ``o_plane_req`` in t+1. A grant in cycle t that leaves the list non-empty clears the request in t+1, and the next head shows in t+2, because the link is read from RAM. A list therefore shows no request for one cycle after each grant that leaves it non-empty, and at most one grant a cycle is taken from one plane's lists.
   * - Ingress buffer to plane
     - A grant is followed by the first cell on ``o_plane_cell`` after at least 4 cycles. ``o_plane_cell`` holds its cell unchanged while ``i_plane_cell_ready`` is low, for any number of cycles, and a cell is taken only in a cycle with ready high. A descriptor reaches ``o_enq`` 3 cycles after it arrives, and ``o_credit_ret`` follows the cycle in which a TLP's last cell leaves (or its local pop) by two cycles.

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
