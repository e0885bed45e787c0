Egress reorder buffer (ins_reseq)
=================================

``ins_reseq`` sits between the four planes and ``ins_tx`` of one egress port.
It grants the reservations that every ingress needs before a TLP may cross a
plane, stores the cells that arrive from the planes in 512 cells of banked
memory, puts the TLPs of each stream back in order and copies them to the
output queue as the queue has room. TLPs of one stream can cross different
planes and arrive out of order, so the unit keeps them in per-plane lists and
releases them by sequence number, letting through early only what the PCIe
ordering rules allow.

Each plane output writes through a skid FIFO that returns a credit to the
plane for every cell it hands to the cell buffer. A cell waits in the skid
until a bank with a free cell is available, so the buffer holds back no
placement margin and the whole buffer outside the source floors is shared.

The unit is built from four parts, one module each, and the shared cell
buffer ``ins_cellbuf_wait``:

=================== =========================================================
Module              Contents
=================== =========================================================
``ins_reseq``       Skid FIFOs and plane credits, the cell buffer, TLP
                    assembly, slot descriptors, depth and sampling, and the
                    connections between the parts
``ins_reseq_resv``  Reservation accounting and the grant or deny decision
``ins_reseq_order`` Release rules, the commit stage and the release lanes
``ins_reseq_lists`` Per-plane lists, their heads, and the tail tables
``ins_reseq_front`` Posted frontier, early-release window and class order
``ins_reseq_copy``  Copy queue, cell window, buffer reads, frees and the
                    cells to ``ins_tx``
=================== =========================================================

Parameters and sizes
--------------------

``NUM_PORTS`` and ``NUM_PLANES`` are the switch parameters. Everything else is
fixed or derived from them and from the package.

================ ======================== ====== ===== =======================
Figure           Rule                     16 / 4 4 / 2 Meaning
================ ======================== ====== ===== =======================
Buffer           8 banks of 64            512    512   Cells of 256 bits
Source floor     16 per source            256    64    Cells reserved for the
                                                       sources
Shared pool      ``min(256, 512 -         256    256   Cells any source may
                 floors)``                             take
Threshold        held + n <= free - n     S / 2  S / 2 Shared cells one
                 per (VC, class)                       (VC, class) can hold
                                                       alone
Window           64                       64     64    Sequence numbers past
                                                       the next release
Plane credits    ``PLANE_CREDITS``        5      5     Credits per plane
                                                       output, and skid depth
================ ======================== ====== ===== =======================

``PLANE_CREDITS`` covers the credit round trip of four cycles: a cell taken
at a plane input in cycle ``t`` reaches ``i_cell`` in ``t+2`` and, while its
skid is empty, is written in that cycle. Its credit is driven in ``t+3`` and
can be spent again in ``t+4``. The fifth credit lets a cell wait one cycle
for a bank without a gap on the plane connection.

Ports
-----

===================== ====== ==================================================
Port                  Dir    Meaning
===================== ====== ==================================================
``i_port_id``         in     This egress port, a constant
``i_resv_req[i]``     in     Reservation request of ingress ``i``, at most one
                             a cycle
``o_resv_rsp[i]``     out    Answer to the request of three cycles earlier
``i_cell[k]``         in     Cells of plane ``k``, one TLP at a time, each sent
                             against a credit
``o_plane_credit[k]`` out    One credit to plane ``k`` for each of its cells
                             that the cell buffer took, registered
``i_tx_room``         in     Free cells of each ``ins_tx`` (VC, class) queue,
                             counting every cell received up to the cycle
                             before
``o_tx_cell[j]``      out    Up to four cells a cycle, lane 0 first, in order
``i_tx_cell_ready``   in     When high, ``ins_tx`` takes every valid cell on
                             ``o_tx_cell`` in that cycle, when low none
``o_depth[vc]``       out    Cells held for the VC: arrived and not yet taken
``o_sample``          out    Source, VC and requester ID of one arriving
                             request
===================== ====== ==================================================

The cells of one TLP are offered in order, and the first cells of TLPs in
release order, lower lane first. While ``i_tx_cell_ready`` is low the same
cells stay on offer, and more may join them behind.

Reservations
------------

A request that arrives in cycle ``t`` is registered, its shared candidates are
picked in cycle ``t+1``, it is decided in cycle ``t+2``, and its answer is
driven in cycle ``t+3``, echoing the VC, class and sequence number. The window
check of step 2 is made in cycle ``t`` against the next number to release of
that cycle, which can only deny more than a check at the decision. The floor
fit and whether the source is the claimant of the stream's (VC, class) are
found in cycle ``t+1``, against the floor and the claims that the decisions of
cycle ``t+1`` leave. Requests from all sixteen sources are decided in the same
cycle. Each request is checked in this order:

1. If the stream has a pending deny, the request is denied unless it has the
   retry flag set and repeats the denied sequence number. Such a deny leaves
   the state as it is.
2. If the sequence number is 64 or more past the stream's next number to
   release, the request is denied. For posted streams that number is the
   frontier ``F`` (see Release rules), for NP and CPL the next number of the
   class.
3. If the TLP fits in the rest of its source's floor, it is granted from the
   floor (``pool`` 0).
4. If the source is the claimant of the stream's (VC, class), it is granted
   from the shared pool (``pool`` 1) once its claim is filled, in that cycle
   or earlier, and otherwise denied.
5. Otherwise it is a shared candidate. The first two candidates round-robin
   from the source after the last first candidate are tried, and the others
   are denied. A candidate of ``n`` cells is granted from the shared pool if
   the room of its (VC, class) is at least ``2n`` after the takes before it
   in that cycle.

The two candidates are picked in cycle ``t+1`` and registered, so that the
decision starts from them. The pick reads the deny and claim state from
registers: a request counts as held only by a deny already pending in cycle
``t+1``, and as a claimant only if its source held the claim of that
(VC, class) before cycle ``t+1`` and its claimant request is not decided in
that cycle. A picked request that the decision of cycle ``t+1`` makes held or
a claimant after all is not tried and is answered by steps 1 and 4, and its
slot goes unused in that cycle. The round-robin pointer moves past the first
candidate picked.

Every deny of step 2 to 5 sets the stream's deny state to the denied
sequence number. A grant clears it. The ingress must drop its later
outstanding requests of the stream and repeat the denied one with ``retry``
set, so the grants of a stream are always in sequence order.

The shared pool has ``S`` cells. The unit keeps one register per
(VC, class), its room: the free shared cells, less the shared cells that the
(VC, class) holds, less twice the cells of its open claim that is not yet
filled. A grant of ``n`` cells to a (VC, class) holding ``h`` needs
``h + n`` to be at most the free cells left after the grant, which is a room
of at least ``2n``. A take of ``n`` cells lowers the room of its own
(VC, class) by ``2n`` and every other room by ``n``, and a return raises them
likewise. The second take of a cycle is checked against the room less the
first take's share, so the two checks are made in parallel.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Situation
     - Result
     - Shared cells
   * - One (VC, class) asks alone
     - It takes cells while ``h + n <= S - h - n``
     - ``S / 2``, 128 with 1-cell TLPs
   * - All six ask at the same rate
     - Each stops when it holds about as many cells as are free
     - About ``S / 7``, 36, stay free
   * - The six fill one after another
     - Each takes half of what the ones before it left
     - ``S / 64``, 4, stay free: 128, 64, 32, 16, 8 and 4 are held
   * - One (VC, class) never returns its cells
     - It keeps at most half the pool, and the others share the rest under the same rule
     - At least ``S / 2`` for the others

The rule keeps at least ``S / 64`` rounded up, 4 cells, free while all six
pairs hold shared cells, and no more than that is guaranteed. About ``S / 7``
stay free only when the six grow alike. The bound follows from the rule alone.
Let ``F`` be the free cells and ``h_1`` to ``h_6`` the cells that the six
pairs hold at some moment, numbered in the order of their last grants before
that moment, the takes of one cycle in the order in which they are checked,
and a fill counting as a grant. Pair ``j``'s last grant left it holding at most
the free cells ``f_j`` after that grant, and its holding has only fallen since.
Every cell taken after that grant was taken by a pair ``i > j`` and is still
held by it or has come back, and a return only raises ``F``, so
``f_j <= F + h_(j+1) + ... + h_6``. Hence ``h_6 <= F``, ``h_5 <= 2F``, and
``h_j <= 2^(6-j) F``, so the six hold at most ``63 F`` and
``S = F + h_1 + ... + h_6 <= 64 F``. Pairs that fill one after another with
1-cell TLPs and nothing returned reach the bound exactly. With ``m`` pairs
holding the bound is ``S / 2^m``. An open claim only makes its pair's check
stricter, so it does not lower the bound.

At 4 free cells a pair holding ``h`` can take ``n`` more only if
``h + 2n <= 4``, so no pair can take a 9-cell TLP, and a 9-cell TLP waits, as
its pair's claim, until the others return cells. This is below the architecture's
statement that ``S / 7`` stays free with all six pairs holding, so that any
class can still take its largest TLP. That statement holds only when the six
grow alike. Progress is not affected, because the pairs that hold cells
return them by the argument of the specification's exit bound (condition C6).

The claimants are kept in their own module, ``ins_reseq_resv_claim``. A source whose shared candidate is denied, tried or not, joins the waiting
set of that (VC, class), with the size of the denied TLP. While a
(VC, class) has no claimant, the next waiting source round-robin from the
last one appointed becomes its claimant, and its cells are kept out of the
room twice from then on. Any other request of the (VC, class) then needs its
own room on top of the claim's, so it can never take what the claimant
needs. A claim is filled in the first cycle in which the room is not
negative, whether or not the claimant asks in that cycle: the fill is the
first of the cycle's two takes, the first candidate moves to the second
take, and fills of several (VC, class) pairs are served round-robin. The
filled cells count as held by the (VC, class). The claimant is granted from
its filled claim, without a take, only for exactly the cells of the TLP it
was denied. Its first request that the floor or its filled claim can take
retires it, and a filled claim that the floor made unnecessary goes back to
the pool. The appointment is made from registers. A waiting source whose request of the
(VC, class) is decided in the same cycle could be granted in it, so its
appointment waits a cycle. The request after a deny of its stream meets the
deny state and is not a candidate, so the wait is one cycle. A source leaves
the waiting set when it is appointed or granted in that (VC, class).

Space goes back to the pool that the grant named when the last cell of the
TLP has been taken by ``ins_tx`` and freed, not at release. The returns are
registered as they arrive. Floor returns are summed and applied in the next
cycle, so decisions see floor space two cycles after the last cell leaves.
Shared returns, and the cells of claims given back, are summed into a second
register, so decisions see shared space three cycles after the last cell
leaves. Floors and shared pool add up to exactly the 512 cells of the buffer
(see Bank placement and progress).

The unit also counts outstanding TLPs per stream (granted and not released).
The window keeps this at 64 or fewer, and an assertion checks it.

The decision is timed from registers. The candidates, their (VC, class) and
cell counts, the floor fit and the claimant of every request are registered in
the pick stage, so a candidate's fit selects its room and last cost from
registers and compares them with its own cells. The cost of a cycle's takes to
each room is registered on its own (``taken_r``) and taken off the room in the
next cycle, so no wide adder follows the fit. The claim that an appointment
keeps out is added to the same registered cost, so no wide adder follows the
appointment either. The pick stage reads no signal
that the fit drives: the deny and claim state it reads are registers, the
returned space is summed per pool as it arrives, the floor fit is computed for
both outcomes of the floor grant being decided, and the window check compares
the high bits of the numbers with and without the low bits' borrow instead of
subtracting them. A deny writes its sequence number whether or not the request
is granted, because the number is read only while the deny is valid, so the
grant drives only the valid bits and the grant counters. ``free_r`` and
``used_r`` are read only by the checks, so synthesis removes them.

=========================================== ========== ======= ===========
``make synth-unit``, slow corner            Flop bits  Slack   Target
=========================================== ========== ======= ===========
``UNIT=ins_reseq_resv``, 16 ports           4,778      +357.7  met, 2.5 ns
``UNIT=ins_reseq``, paths into ``u_resv``   56,373     +201.7  met, 2.5 ns
=========================================== ========== ======= ===========

The second row is the worst endpoint inside ``u_resv`` of the joined unit.
``make synth-unit UNIT=ins_reseq`` reports only the unit's worst paths, which
lie in the copy (-72.3 ps), so this figure was read from a timing report of the
paths that end in ``u_resv``, written by a script kept outside the project
after the same synthesis. The flop bits are those of the whole joined unit.

The worst path of ``ins_reseq_resv`` alone runs from the registered floor
returns (``ret_floor``) through the floor fit and the pick into ``cand2_r``.
The decision path, from the registered request through the fit and the grant
into ``next_grant_r``, has 438.7 ps of slack.

============================== ==================================================
Assertion                      Meaning
============================== ==================================================
``a_pool_conserved``           Shared cells held by the six pairs plus free cells
                               equal ``S``
``a_free_not_negative``        The free count never wraps below zero
``a_room_matches_pool``        Each room equals free less held less the claim
                               kept out
``a_filled_claim_held``        A filled claim's cells are among the held cells
``a_floor_limit``              No source holds more than 16 floor cells
``a_two_takes``                At most two takes from the pool a cycle
``a_window_limit``             At most 64 outstanding TLPs per stream
``a_one_claimant``             At most one claimant per (VC, class), never in the
                               waiting set
``a_takes_bounded``            A cycle's cost to a room is below 64
``a_picks_apart``              The two picks are one-hot, apart, and the second
                               only with a first
``a_pick_fields``              The registered candidate fields are those of the
                               picked requests
``a_request_fields``           A registered request's (VC, class) one-hot matches
                               its fields
``a_request_checks``           A registered floor fit and claimant flag match the
                               floor and claims seen at the decision
``a_unused_retire_by_floor``   A claim closes unused only when the floor takes
                               its claimant
============================== ==================================================

Reservation tests
~~~~~~~~~~~~~~~~~

The tests of ``test_reseq_resv`` check the answers and the cells held against
a model of the threshold kept by the testbench, never against the unit's own
counts:

========================================= ====================================
Test                                      What it covers
========================================= ====================================
``test_threshold_rules``                  Floor, threshold and claimant
                                          answers one by one, for three
                                          (VC, class) pairs in turn
``test_lone_class_holds_half_the_pool``   One class from every source fills
                                          every floor and exactly half the
                                          pool
``test_six_pools_keep_a_seventh_free``    All six pairs at the same rate hold
                                          within the rule, and at least
                                          ``S / 64`` rounded up stays free
                                          (34 at seed 1, about ``S / 7``)
``test_six_pools_filled_in_turn``         Six pairs filled one after another
                                          hold 128, 64, 32, 16, 8 and 4 and
                                          leave exactly ``S / 64``, 4, free
``test_held_reads_leave_room_for_others`` Reads held by zero NP credits fill
                                          their floors and half the pool, and
                                          writes on VC 0 and completions on
                                          VC 1 still pass
``test_claimants_among_small_requests``   Three claimants of 9-cell writes
                                          among 1-cell writes and
                                          completions, within the wait bound
``test_large_write_wait_bounded``         One claimant of 9-cell writes
                                          against fifteen sources of 1-cell
                                          writes, within the wait bound
========================================= ====================================

Reservation proof
~~~~~~~~~~~~~~~~~

``dv/formal/resv/resv.sby`` checks ``ins_reseq_resv`` at 4 ports with
``S`` = 256 (``make formal``, task ``pool``). The harness drives every request,
frontier, return and release input freely, except that classes and sizes are
legal, and the unit assumes that the buffer returns only cells that it holds.
The pool, room, filled claim and floor assertions above are written a second
time as immediate assertions on the current state, in widths that hold every
sum, beside the invariants that an induction needs: the registered request
and candidate fields agree with each other, picks and claims are one-hot, and
request, claim, cost and return sizes are within their bounds. Each of them is
also a concurrent assertion (``a_pool_conserved``, ``a_free_not_negative``,
``a_room_matches_pool``, ``a_filled_claim_held``, ``a_takes_bounded``,
``a_floor_limit``, ``a_request_fields``, ``a_request_checks``,
``a_request_sizes``, ``a_pick_fields``, ``a_picks_apart``,
``a_one_claimant``, ``a_filled_only_open``, ``a_claim_sizes`` and
``a_waiting_sizes``), which every unit test runs.

The check is bounded at depth 8: two cycles of reset and six cycles after it,
which covers a request from arrival to its grant and the first return of
granted cells to the counts, but not one TLP's passage from grant to release
(about 21 cycles). ``make build/formal/resv.ok`` passed in 72 s. Deeper
runs were not decided.

Runs on the final checks or on the revisions just before them, none
committed:

============================================= ================================
Run                                           Result
============================================= ================================
Bounded, depth 24, bitwuzla                   Steps 0 to 6 passed in 18 s,
                                              step 7 in 4 minutes, step 8
                                              open after 4 more minutes
k-induction, depth 1, bitwuzla                Open after 10 minutes
k-induction, depth 1, deny and window state   Open after 4 minutes (bitwuzla),
cut free                                      3 (yices), 13 (boolector)
k-induction, depth 1, ``S`` = 32, with the    Open after 10 minutes
size bounds
Property-directed reachability (abc pdr)      Stopped after 5 minutes with
                                              outputs open
============================================= ================================

The solver time goes into the sums that tie the per-pool counts to the free
count once returns flow, so the pool is not proven never to be overcommitted
beyond six cycles after reset. The simulation assertions check the same
properties in every test.

Arrival
-------

Each plane output feeds a skid FIFO of ``PLANE_CREDITS`` cells. The plane
sends a cell only against a credit, and the credit is returned one cycle after
the cell buffer takes the cell, so the skid can never overflow. While the FIFO
is empty, an arriving cell bypasses it and is offered to the cell buffer in
the cycle it arrives. It enters the FIFO only if the buffer does not take it
in that cycle, and from then on the FIFO head is offered in every cycle. A
cell never passes an older cell of the same plane. The buffer takes the
offered cell, or leaves it waiting, and gives the cell's address with the
take.

The unit collects the addresses of each plane's TLP as its cells are taken,
and calls the TLP by the address of its last cell (its slot). The cell buffer
writes at most one cell per bank in a cycle, so the TLPs that complete in one
cycle have their slots in different banks. When the last cell is offered, two
facts about the TLP are found in that cycle and registered with its
completion:

* whether its posted barrier is met, compared with the posted frontier of its
  source and VC as registered at the start of that cycle, and
* the list that it joins, one-hot over (source, VC, kind).

The frontier used is one cycle older than the one that the lists see. A
frontier only moves forward, so the older one can only report a barrier as
unmet for one cycle longer. An IDO write whose barrier is met only by the
newer frontier joins its in-order list instead of the early list, which the
ordering rules allow. When the last cell is taken the TLP is complete. In the
next cycle it joins its list, and its descriptor (the addresses of its first
cell and of its other cells but the last, RO, IDO, pool and dword count) goes to
the slot table (see Storage):

=========== ================================================================
List        TLPs
=========== ================================================================
Posted      Posted TLPs that must wait for ``F``
Early       Posted TLPs with RO set, or with IDO set and a met ID barrier
NP          Non-posted requests
CPL         Completions
=========== ================================================================

There is one list of each kind per source, VC and plane, in arrival order. A
plane delivers the TLPs of one stream in sequence order, so the next TLP of a
stream is always at the head of one of its lists. Registers hold, per list,
only the valid bit, the head's slot and the head fields that the release
decision compares:

============ ====== =====================================================
Head field   Bits   Why the width suffices
============ ====== =====================================================
Number       6      An unreleased TLP is at most 63 past the next number
                    of its stream, because a request 64 or more past it is
                    denied. The number is compared modulo 64.
Barrier      8      NP and CPL only. The restamp keeps a barrier at most
                    64 ahead of ``F``, so the compare modulo 256 never
                    reads a barrier as met too early. It can read "not
                    met" once ``F`` is 128 or more past, which the
                    checkpoint covers (see Release rules).
Met, RO      1 each NP and CPL keep met, CPL keeps RO. The RO bit of other
                    TLPs goes in the descriptor.
Size         4      Cells, for the room check of the commit
============ ====== =====================================================

The assertion ``a_arrival_in_window`` checks the first distance for every
arriving TLP. The second has no assertion, because ``F`` can run 2,048 or
more past a barrier while the TLP waits on a plane, and a 12-bit difference
then cannot tell a barrier far behind from one ahead. The whole number of a released TLP is
formed from its stream's next number
(``F`` for posted) and the six bits, and its barrier is not passed on,
because nothing after the lists reads it. The rest of each list is a chain of
links in the slot table: the link of a TLP holds a valid bit, the slot and the
head fields of the TLP after it. A popped TLP whose link is not valid is the
last of its list.

The tails are kept in a table per plane, because a plane appends only to its
own lists, with one word per source and VC that holds the tails of the four
kinds. The word of the list that an offered last cell joins is read in the
cycle of the offer, and the tail is written in the next cycle, when the TLP
completes. A read in the cycle of the write returns the old word, so a tail
written in the cycle of the read is taken from a register instead. Each table
has one read and one write a cycle and never waits.

When a TLP joins a list that is not empty, a link is made at the list's tail.
No link is made when that tail is released alone in the same cycle, because
the new TLP then becomes the head. The link waits in a register for a cycle
and then in a queue of its plane until its bank of the slot table is free, and
a link whose slot is popped while it waits is dropped. A pop reads the slot
table in the cycle of its release and uses the data in the next cycle. A link
that is not yet in the RAM at the read, because it was made in that cycle,
still waits, or is written at the end of that cycle, is taken from where it
is. The compares are made in the cycle of the read and registered, so the
cycle that uses the link only selects.

Bank placement and progress
---------------------------

The cell buffer's banks are single-port. A write takes a bank that has a free
cell and that no read uses in that cycle, the bank with the most free cells
first. A write that has waited two cycles is urgent and takes a bank with a
free cell whether or not a read wants it, and urgent writes are ranked from a
lane that rotates every cycle. Reads go first otherwise. Three properties
follow, and each is checked by an assertion in every test.

A reserved cell always finds a free cell. Floors (16 per source) and the
shared pool add up to 512 cells, the size of the buffer, and a reservation is
returned only after the TLP's last cell has been freed. Every cell in a skid
belongs to a granted TLP, so the cells in the buffer plus those in the skids
never exceed 512. Whenever a skid holds a cell, the buffer has at least as
many free cells as all the skids hold (``a_reserved_cells_fit``).

At least one write a cycle proceeds once a write has waited two cycles. By
the first property some bank has a free cell, and the top-ranked urgent write
takes the bank with the most free cells. So the buffer never spends more than
two cycles in a row with writes waiting, free cells and nothing written
(``a_one_write_proceeds``), and no wait can depend on another in a cycle.

A paused plane connection gets its cells through within a bound. A cell that
waits for a bank, in the skid or on the bypass, waits two cycles to become urgent and then at most one turn of the urgent
lanes, ``NUM_PLANES`` cycles, before it is taken. It waits no more than five
cycles at full size (``a_skid_head_wait_bounded``). Its credit is back at the
plane in the next cycle, so a connection that has run out of credits sends
its next cell within seven cycles, and a skid full of five cells drains
within 30 cycles. A last cell that is held back for the slot table's links
(see Storage) is not on offer while it is held, and that hold ends within the
bound of ``a_link_wait_bounded``, so the bound grows by that much for a last
cell. The plane's own wait for a connection is bounded by its aging claim.

Storage
-------

================= ======================== ================= =================
Table             Entries                  Where             Accesses a cycle
================= ======================== ================= =================
Cells             512 x 256 bits           8 single-port     4 writes, 4 reads
                                           banks of 64
                                           (macros)
Slot table        512 x 112 bits: 82 of    8 banks of 64     1 write and
                  descriptor, 30 of link   words, one per    1 read per bank
                                           cell bank, each
                                           ``ins_reseq_ram``
                                           on two 64 x 64
                                           register-file
                                           macros
Tails             32 x 36 bits per plane,  one                1 read, 1 write
                  one slot per kind        ``ins_reseq_ram``  per plane
                                           per plane on a
                                           32 x 46 register-
                                           file macro
Link queues       5 links per plane        registers         1 push, 1 write
Staged writes     1 per bank               registers         1 write
List heads        512 lists, 14 to 29 bits registers         all heads each
                  each                                       cycle
Skid FIFOs        5 x 307 bits per plane   registers         1 push, 1 pop
================= ======================== ================= =================

The slot table holds one word per slot. The bank of a slot is the bank of the
TLP's last cell, which the cell buffer wrote in the cycle before, and the cell
buffer writes one cell per bank in a cycle. The descriptors of the TLPs that
complete in one cycle therefore go to different banks and never wait. Each
bank's write is registered, so the RAM is written one cycle after the write is
chosen, and a read of the same word in that cycle takes the staged write's
bits over the RAM's. A descriptor and a link go into different bits of one
word at different times, so the wrapper writes under a bit mask. A
descriptor also clears the link's valid bit, so that a TLP in a reused slot
has no successor until its own link is written. The table needs 16 macros and
65,536 bits, one copy.

The tail tables hold 1,152 bits each, below the 4 kbit at which the RAM
wrappers move to macros. ``ins_reseq_ram`` puts them on one
``fakeregfile_32x46`` each all the same (``SMALL``), because the 4,608 bits
of the four tables would otherwise be flops. At 4 ports they are flops.

A link goes to the bank of the TLP it follows, which any other write may also
want. A descriptor takes its bank first, and each plane queues its links, the
oldest first, from a rotating plane priority. While a plane's queue and its
link register hold four or more links, the plane's next last cell is not
offered to the cell buffer, so that the queue of five never overflows. While a
link has waited two cycles, no plane's next last cell is offered, so that the
next cycle writes no descriptor and the link takes its bank. A cell already on
offer stays on offer. A link is written within ``2 + 2 x NUM_PLANES + 2``
cycles of reaching the head of its queue (``a_link_wait_bounded``).

Each release lane reads one word a cycle, and a bank serves one read. Where
two lanes want one bank, a commit keeps it from a chain and lane 0's commit
from lane 1's, and the lane that gives way releases nothing in that cycle.
Nothing follows more than one link in a cycle.

Release rules
-------------

Sequence numbers are 12 bits and wrap. "``F`` has reached ``b``" means that
``(F - b) mod 4096`` is below 2,048.

Per source and VC, ``F`` is the number of the next posted TLP not yet
released. A 64-bit window, indexed by sequence number modulo 64, marks posted
TLPs released early. ``F`` steps over up to four marked numbers a cycle, and
over the number of an in-order posted TLP in the cycle it is released. A list
head is eligible when:

============= ===============================================================
List          Eligible head
============= ===============================================================
Posted        Its number is ``F``
Early         Always
NP            Its number is the next NP number and its barrier is met, or its
              number is below ``met_upto``
CPL           Its number is the next CPL number and its barrier is met, or its
              number is below ``met_upto``, or it has RO set
============= ===============================================================

A head that was released in the previous cycle is not eligible while its list
is being popped.

The number compares are made a cycle ahead, on the heads that the lists will
have, against the next number to release and the one after it. The release
decision then only records how far each next number moved. When ``F`` moves
by two or more in one cycle, the head at the new ``F`` becomes eligible a
cycle later than it could. This only delays it.

A barrier is met once ``F`` has reached it. The compare is made when the TLP
arrives and in every cycle at each list head, and a met result is latched in
the head and in the list link that points to the TLP. The compare at arrival
takes all 12 bits, the one at the head the 8 bits that the head keeps. That
alone is not enough, because ``F`` can run 128 or more past a barrier while
the TLP waits behind another TLP of its list or on a plane, and the 8-bit
compare then reads "not met". The unit
therefore also keeps a barrier checkpoint per source and VC, as the ordering
model specification decides (section Findings):

================= ===== =====================================================
Register          Width Meaning
================= ===== =====================================================
``cp_posted``     8     Next posted number to grant when the checkpoint was
                        taken
``cp_seq[cls]``   8     Next NP or CPL number to grant when it was taken
``met_upto[cls]`` 8     Every NP or CPL TLP of the stream below this number
                        has met its barrier
================= ===== =====================================================

In every cycle in which ``F`` has reached ``cp_posted``, ``met_upto`` takes
``cp_seq`` (or the next number to release if that is further) and a new
checkpoint is taken from the grant counters of the reservation part. When a
TLP is released and ``met_upto`` equals the next number to release,
``met_upto`` moves on with it, so it is never behind the next number to
release. All registers reset to zero.

This is sound because barriers only name posted TLPs that were granted before
the TLP itself. A TLP numbered below ``cp_seq`` was granted before the
checkpoint, when at most ``cp_posted`` posted TLPs had been granted, so its
barrier is at most ``cp_posted``. The compares cannot wrap, and 8 bits are
enough for them: ``cp_posted`` is never more than 64 ahead of ``F``, because
the window holds grants to 64 past ``F``, and ``met_upto`` and ``cp_seq`` lie
within 64 of the next number to release. A checkpoint closes as soon as the
posted TLPs granted before it have all been released, so a TLP held anywhere,
for any time, is covered by the second checkpoint after its grant. Note that
the 8-bit compare of a barrier at a head can only err towards "not met",
because a barrier is never more than 64 ahead of ``F``.

Release arbitration
-------------------

Each ``ins_tx`` queue (VC, class) has an arbiter. Each source offers its
eligible head for that queue: for posted, the in-order head if there is one,
otherwise an early head chosen round-robin over the planes. Release takes two
stages, which overlap, so a queue can release a TLP in every cycle:

========= ====== ==============================================================
Stage     Cycle  Work
========= ====== ==============================================================
Commit    t      Per queue, choose the next TLP round-robin among the eligible
                 heads and register it as the queue's commit, with its slot,
                 number and cell count. Give the two release lanes the first
                 two queues, from the release pointer, that will hold a commit
                 with room in t+1.
Release   t+1    Each lane reads the link and descriptor at its queue's
                 committed slot, and releases that TLP if its queue has room
                 and the copy queue has an entry. The release pointer moves
                 past the queue of the first lane that released.
========= ====== ==============================================================

A queue takes a new commit when it has none or when its commit is released in
that cycle. While a stream's commit may leave in the current cycle, the commit
stage looks for that stream's next number one further on, so that its
following TLP can be committed at once, and leaves the committed early list
out of that cycle's choice. If the commit is not released, the new choice is
discarded and the commit is kept, so a queue holds its choice until it has
room for the whole TLP, and a large TLP cannot be starved by small ones.

The lanes are given their queues a cycle ahead, so that the read address of
a commit comes from a register. A queue keeping its commit gets a lane if the
room left after the current cycle fits the committed TLP, which is exactly the
condition it is released on. A queue taking a new commit gets a lane if any
room is left, because the new TLP's size is known too late in the cycle. A
lane whose queue turns out to be too full, or finds no copy-queue entry,
releases no commit and is free for a chain. Lane 1 also releases no commit
where its commit is in the same bank of the slot table as lane 0's. Both
lanes report their releases to the copy in lane order, and when only lane 1
releases, its TLP goes out on lane 0 with the word that lane 1 read. The room
that decides which queues get a lane is compared for each outcome of the
cycle's releases, one compare each from ``i_tx_room``, and the releases only
select. For a chain that outcome is taken as if the released TLP had a
successor in its list, because whether it has one comes with its link from
the slot table, late in the cycle, and reaches every list. Where it has none,
its queue is judged by the room that the stale link's size would leave, so it
can be kept from a lane for a cycle. The chain itself, and every release,
still checks the room exactly.

A release whose queue takes no new commit in the same cycle arms a chain on
its lane. In the next cycle the link that the release read names the TLP after
it in its list, and that TLP is released in that cycle, straight from the
link, if all of the following hold:

* its list held it when the release popped its predecessor,
* it carries the next number of its stream (any number for the early list),
* for NP, its barrier was met at arrival, ``F`` has reached it now, or the
  checkpoint covers the next number, and for CPL the same or RO is set,
* its queue has room for it, and the copy queue has an entry for it, and
* a lane releases no commit in that cycle.

A chained posted TLP is marked in the window of early releases in the next
cycle, as an early release is, and ``F`` steps over it from there, so that
the chain's decision, which comes late in the cycle, does not drive the
frontier. ``F`` then lags a chained posted release by two cycles, which only
delays what waits for ``F``. A chained NP or CPL TLP steps its class number
at once.

The queue holds no commit while its chain runs, because the chain is armed
only where the queue took none, so a queue never releases twice in a cycle.
A chained release arms the next chain in turn, so a list gives a TLP every
cycle, and a list filled at one TLP a cycle also drains at one a cycle. The
chain is placed on a free lane before its check is known, and the lane reads
the slot table at the successor's slot, so that the chain's own link and
descriptor are read in the cycle of its release. A chain also gives way to a
commit, and chain 1 to chain 0, in a bank of the slot table. A chain whose check fails
releases nothing and leaves no state behind. Its TLP is then the head of its
list, is offered to the commit stage in the next cycle and is chosen there as
any other head, so a barrier that is met later is seen there. No lane is given
to a chain ahead of time, so a chain never costs another queue its lane.

A stream whose next TLP is in another of its lists is found by the commit
stage, which compares every head with the next number of its stream and the
two after it, a cycle ahead. When a chain ends because the stream's next TLP
is in another list, that TLP is committed one cycle later, so the stream loses
one cycle at each such switch.

Room is ``i_tx_room`` of the previous cycle less the cells released to that
queue and not yet taken, and less the cells released in the current cycle.
The room in ``ins_tx`` only grows except through the cells handed to it, so
this never overstates it.

``make build/test/reseq/sim/test_reseq_order.ok`` measures 1.00 TLPs a cycle
for 1-cell writes of one stream on one plane, held and streamed, and 1.00 for
the same stream spread over four planes. Four one-list streams on two posted
queues drain at 1.88 TLPs a cycle, short of two because two releases of a
cycle must read different banks of the slot table and the copy queue fills
now and then (a known limitation). Sixteen reads of one list
whose barrier is met only after they arrived leave one a cycle.

Copy to ins_tx
--------------

The copy queue holds up to eight released TLPs with their descriptors. The
copy counts the TLPs released whose first cell it has not yet handed to
``ins_tx``, and offers the release stage the lesser of its free queue entries
and ``COPY_FLIGHT_TLPS`` (12) less that count, from a register. At most 12
released TLPs are therefore ever waiting for their first cell, which is the
rule under which ``ins_tx`` reports its whole cell room (see ``ins_tx``,
Output queue). Each
cycle the cells of its two oldest TLPs are laid out in order, up to four, and
appended to a window of 32 cells. A TLP released into an empty queue is laid
out in the cycle of its release. The address of each cell comes from the
descriptor, so no link is followed. For each of the eight banks the oldest
unread cell of the window in that bank is found, and the four oldest of these
are chosen, one per read port, so no two reads meet on a bank. This choice is
made in ``ins_reseq_copy_pick``. Per bank, the
unread cells at or past the window head are placed below all unread cells in
a vector of 64 bits, and its lowest set bit is the oldest cell. Its place in
that vector is the cell's age, and the eight banks are ranked by it. The age
split at the window head and the head entries of the four output lanes are
kept in registers. The chosen
reads are issued from registers in the next cycle. A read that loses its
bank to a waiting write frees its cell for another choice a cycle later. The
oldest cells whose data has arrived, up to four and in order, are offered to
``ins_tx`` with the TLP's metadata on every cell. Offered cells leave, and are
freed, only in a cycle in which ``i_tx_cell_ready`` is high. The reservation
of a TLP is returned when its last cell leaves.

Depth and sampling
------------------

``o_depth[vc]`` counts cells arrived from the planes, in a skid or in the
buffer, and not yet taken by ``ins_tx``, per VC. ``o_sample`` is registered.
It shows the source, VC and requester ID (bits 63:48 of the first cell,
header DW1) of the first cell of a posted or non-posted TLP that arrived two
cycles before, taking the lowest plane when several arrive.

Reset
-----

``i_rst_n`` clears the accounting, deny states, claimants, lists, frontiers,
link queues and staged writes of the slot table, skid FIFOs, returned
credits, the copy queue and window, and the cell buffer's free lists. TLPs in the buffer are lost, which is the core reset's
meaning for the whole switch. The planes start again with all their credits.
From the first cycle after reset a request is answered and a cell is
accepted.

Assertions
----------

================================ ==================================================
Label                            Property
================================ ==================================================
``a_floor_limit``                A source floor never exceeds 16 cells
``a_shared_limit``               The shared pool never exceeds its size
``a_class_cap``                  No (VC, class) exceeds its cap
``a_window_limit``               A stream never has more than 64 outstanding
``a_two_picks``                  At most two shared candidates granted a cycle
``a_caps_fit_pool``              The caps add up to no more than the shared pool
``a_one_claimant``               A (VC, class) has at most one claimant
``a_claimant_not_waiting``       A claimant is not in its waiting set
``a_arrival_in_window``         An arriving TLP is less than 64 past the next
                                 number of its stream
``a_tail_read_current``         The tail read for a link is the list's last entry,
                                 also when it was written in the cycle of the read
``a_single_is_tail``             A popped entry has no link exactly when it is its
                                 list's last entry
``a_bank_matches_addr``          The bank of a copy window entry, decoded as it
                                 entered, is the bank of its cell address
``a_two_releases``               At most two releases a cycle
``a_one_release_per_queue``      A queue releases at most one TLP a cycle
``a_chain_on_empty_queue``       A chain releases only on a queue with no commit
``a_chain_on_free_lane``         A chain releases only on a lane with no commit
``a_chains_on_two_lanes``        Two chains are placed on different lanes
``a_commit_banks_differ``        Two commits released in a cycle read different
                                 banks of the slot table
``a_desc_banks_differ``          Descriptors of one cycle go to different banks
``a_link_push_has_room``         A link never arrives at a full queue
``a_link_wait_bounded``          A waiting link is written within 12 cycles at
                                 full size
``a_room_kept``                  Cells in flight to a queue stay bounded
``a_commit_stays_eligible``      A held choice stays eligible until released
``a_slot_free_on_arrival``       A completed TLP's slot is not in use
``a_release_of_held_slot``       Only a slot in use is released
``a_cell_for_this_port``         Every cell is addressed to this egress
``a_skid_never_overflows``       No cell arrives at a full skid
``a_taken_only_offered``         The buffer takes only offered writes
``a_cell_written_once``          A write never lands on a cell in use
``a_one_address_per_write``      Two writes of a cycle get different cells
``a_free_only_held``             Only cells in use are freed
``a_reserved_cells_fit``         Free cells cover every cell in the skids
``a_one_write_proceeds``         Writes never wait more than two cycles in a row
                                 with free cells and nothing written
``a_skid_head_wait_bounded``     A skid head is written within five cycles
``a_read_data_follows_grant``    Read data arrives one cycle after each grant
``a_read_lands_in_window``       Read data goes to a waiting window entry
``a_offer_held_while_not_ready`` Cells on offer stay while ``ins_tx`` is not ready
``a_queue_no_overflow``          The copy queue never overflows
``a_window_no_overflow``         The cell window never overflows
``a_first_free_lowest``          The cell buffer writes a bank's lowest free cell
``a_head_lane_matches``          The registered head lanes of the copy window match
                                 the window
``a_from_head_matches``          The registered age split of the copy window
                                 matches the window
``a_flight_kept``                At most ``COPY_FLIGHT_TLPS`` released TLPs wait
                                 for their first cell
================================ ==================================================

Verification
------------

The testbench is in ``dv/units/reseq`` and runs the unit at 16 ports and 4
planes. It drives the reservation protocol of sixteen ingress ports as
the interface specification states it (in-order requests, up to four
outstanding per stream, retry after a deny, NP and CPL requests held back and
restamped at request). Granted TLPs cross randomly chosen planes with random
delays and gaps. Its plane model sends a cell only against a credit, starting
with ``PLANE_CREDITS`` per plane, and can delay or hold back the credits that
the unit returns. Its model of the output queue checks that the room is never
exceeded and can take cells in only some cycles. Its model of the release
rules checks every TLP that leaves: no TLP is lost, duplicated or altered,
posted TLPs do not pass earlier posted TLPs except by RO or by the ID barrier,
NP and CPL leave in class order after their barrier, and floors, shared pool
and caps hold at every grant. It also fails if the unit returns more credits
than cells were sent. Each test also fails if the simulation log shows a
failed design assertion, among them those of Bank placement and progress and
the ones that no cell is written twice or freed while not in use.

Every test of ``test_reseq``, ``test_reseq_order``, ``test_copy_rate`` and
``test_reseq_resv`` passes, or fails as expected where it is so marked, on the
simulator and on Verilator at seed 1 with the tail tables
(``make build/test/reseq/sim/test_reseq.ok`` and the other three modules, and
the same with ``verilator``). At 4 ports and 2 planes only ``test_reseq_order``
was run, on the simulator and before the tail tables, with ``RESEQ_PORTS=4``, ``RESEQ_PLANES=2`` and the
same parameters for the harness. All its tests pass there but
``test_four_plane_rate``, which reaches 0.67 TLPs a cycle (0.50 before the
chained releases, see Known limitations).

The buffer places writes on the banks with the most free cells, so parked
cells spread evenly over the eight banks and the free cells stay spread too.
Both near-full tests therefore park the buffer in a fixed pattern. Every source
floor is filled with 1-cell reads on VC 1, and the shared caps of the
completion queues and of posted VC 1 and VC 0 with 1-cell TLPs, 508 cells in
all. These are sent in alternate batches of one cell per plane, four cycles
apart, so that the placement sees the counts of the last batch. The floors
then fill one half of the banks, and all free cells and the cells of posted
VC 0 lie in the other half. When posted VC 0 is opened, the copy reads the
same four banks that the planes write.

At seed 1 on Verilator, ``test_writers_wait_near_full`` came within 4 free
cells, writes waited 351 plane-cycles and 90 reads lost their bank to a
waiting write. ``test_reads_meet_writes_on_bank`` saw 637 plane-cycles of
waiting writes, 134 reads lost to a waiting write, 79 cycles with both, and
165 plane-cycles in which a plane connection paused for want of a credit. It
no longer raises ``NoBankMeeting``, so the simulator reports it as failed
until its expected-failure marker is removed.

The testbench keeps its own map of held cells from two probes of the
harness, the cells written by the cell buffer and the cells freed by the copy.
A cell written while held, or freed while not held, is an error, and after
every drain no cell may be held and the buffer must report 512 free cells.
These checks run in every test of the bench, beside the design assertions
``a_cell_written_once`` and ``a_free_only_held``.

Two tests of ``test_reseq_order`` cover the tail tables, whose reads are
checked against a copy of the tails in flops by ``a_tail_read_current`` and
``a_single_is_tail``:

================================ ==============================================
Test                             What it covers
================================ ==============================================
``test_tail_table_back_to_back`` One 1-cell stream pinned to each plane, held
                                 behind closed queues and then sent with gaps,
                                 so that a plane appends to one list in
                                 consecutive cycles and reads the tail written
                                 in the cycle before, and a TLP joins a list
                                 whose lone entry leaves in that cycle
``test_tail_table_near_full``    The buffer parked as in the near-full tests,
                                 then 1-cell writes of posted VC 0 on every
                                 plane streamed through the lists with only
                                 that queue open
================================ ==============================================

At seed 1, on the simulator and on Verilator alike,
``test_tail_table_back_to_back`` took 366 tails from the write of the cycle
before and saw one TLP join a list whose lone entry left in that cycle, and
``test_tail_table_near_full`` parked 496 TLPs with 16 cells free, took 146
tails from the write and saw 8 such joins. The slot table's link writes that
wait for their bank, and reads of them in the next cycle, are covered by
``test_slot_table_waits`` (758 plane-cycles with links waiting, 25 reads of
waiting links and 21 reads of words written in the cycle of the read).

``test_copy_rate`` models the output queue as the interface between the two
units states it, rather than running ``ins_tx``: caps of 128, 64 and 64 cells,
20 descriptors a queue of which the room counts 16, and the room bounded by the
free counted descriptors while fewer than 12 are free. The model fails a test
if a queue is given more than 20 TLPs. Before the 12-TLP rule it
measured 1.23 cells a cycle with pinned planes and 1.25 with random planes,
which matched the top-level figure, and with the rule it measures 3.33 and
3.32. With its threshold set to 2 instead of 12 in a copy of the test,
``test_copy_keeps_descriptors`` failed as it should.

The deliberate test bugs of the earlier design were not run again on this
one.

Release-order proof
-------------------

``dv/formal/reseq/fv_reseq_order.sv`` checks ``ins_reseq_order`` at 4 ports
and 2 planes against a model of the release rules. Its environment creates
TLPs of two sources in all three classes, with RO, IDO and two ID classes,
queues each on one of the two planes (two deep, so a stream can arrive out of
order), delivers them when it chooses, and opens or closes the output queue
room and the copy queue. The proof instance has 8 TLP slots instead of 512,
and sequence numbers stay below 28, so wrapping is not covered there.

============================ ===============================================
Property                     Meaning
============================ ===============================================
``a_release_known``          A released TLP has arrived and is not released
                             twice
``a_release_intact``         Its source, class, number and size are unchanged
``a_release_in_order``       Posted, class and barrier order hold as in
                             Release rules
``a_release_in_time``        With room downstream, a TLP that may leave does
                             so within 16 cycles (simulation only, with
                             ``-D PROGRESS``)
============================ ===============================================

The first three are immediate assertions for SymbiYosys
(``dv/formal/reseq/reseq.sby``, engine ``abc bmc3``) and concurrent
assertions for simulation. The harness drives the arrival inputs of
``ins_reseq_order`` from its own model as the cell buffer does: each plane
offers the TLP at the head of its queue with the list it joins, for the tail
read, and the TLP completes in the next cycle with the barrier result found
at the offer. It offers no TLP on a plane that the slot table holds back. The proof instance includes
the slot table with 8 slots, one per bank, so that the descriptors of one
cycle never share a bank, as at full size, with its link queues, staged
writes and forwarding, the chains and the early head compares.

The proof is bounded at depth 10: two cycles of reset and eight cycles of
operation. A TLP created in the first cycle after reset is released five
cycles after its grant, one of them between its offer and its completion, so the bound covers one TLP's passage from grant to
release and the releases behind it to the end of the bound, chained ones
among them. It passes (``make build/formal/reseq.ok``). The induction does
not close on this harness, whose model counters are not bounded by the
design, so the proof is not run in prove mode. A bound of 20 did not finish
step 9 in two and a half minutes, and ``a_release_in_time``, whose 16 cycles
are beyond any bound that finishes, is checked in simulation only. The proof
covers ``ins_reseq_order`` alone, not the skid FIFOs, the cell buffer or the
copy.

The random simulation run, ``sim_reseq_order`` with ``dv/formal/reseq/sim.f``
on the simulator, uses 12-bit sequence numbers. With the tail tables and the
offer cycle it released 11,530 TLPs in 20,000 cycles with no failed assertion
at seed 1, 11,537 at seed 2 and 11,454 at seed 3, and with ``-D PROGRESS``,
which keeps the room open and checks ``a_release_in_time``, 11,564 at seed 1.

Measured figures
----------------

From ``test_latency_and_rate`` and ``test_reseq_order`` at seed 1
(``make build/test/reseq/sim/test_reseq.ok`` and
``make build/test/reseq/sim/test_reseq_order.ok``):

========================================== ========== ======================
Figure                                     Measured   Budget or target
========================================== ========== ======================
Last cell in to first cell out, idle       8 cycles   8 (write 3, release 2,
                                                      copy 3)
Release rate, 1-cell TLPs, full buffer     1.73 a     2 TLPs a cycle
                                           cycle
One list, held and streamed                1.00 a     1 TLP a cycle
                                           cycle
One stream over four planes                1.00 a     1 TLP a cycle
                                           cycle
Four one-list streams on two queues        1.88 a     2 TLPs a cycle
                                           cycle
========================================== ========== ======================

From ``make synth-unit UNIT=ins_reseq SYNTH_THREADS=2`` at full size, at
commit d3d1777, and the second row with the reservation part and the copy as
black boxes at commit 86fde5a:

========================================== ========== ======================
Figure                                     Measured   Budget or target
========================================== ========== ======================
Worst slack, slow corner                   -42.5 ps   0
Worst slack without reservations and copy  +35.2 ps   0
Flop bits, whole unit                      45,775     22,000
Flop bits outside reservations, copy,      22,772
skids and cell buffer
Slot table macros (``fakeregfile_64x64``)  16
Tail table macros (``fakeregfile_32x46``)  4
RAM bits outside the cell banks            71,424
========================================== ========== ======================

The release rate includes filling and emptying the pipeline. With the tail
tables, ``make build/test/reseq/sim/test_reseq.ok`` measured 1.73 TLPs a cycle
for the drain of 400 held 1-cell writes (1.78 before), a drain of held 9-cell
writes at 3.09 cells a cycle (3.25 before) and the 9-cell stream from every
source at 3.49 cells a cycle out (3.65 before). The lane choice now leaves
out whether a chained TLP exists (see Release arbitration), which can give a
lane to a queue that then releases nothing, and that is the likely cause of
the difference, which was not measured apart. ``test_copy_rate`` measures the
copy at 3.32 cells a cycle with pinned planes and 3.37 with random planes,
against the 2.53 of line rate.

Known limitations
-----------------

* Timing is not met. ``make synth-unit UNIT=ins_reseq SYNTH_THREADS=2`` at 16
  ports and 4 planes, slow corner, misses 2.5 ns by 42.5 ps with 45,775 flop
  bits and 285,766 cells (commit d3d1777). The 50 worst endpoints are all in
  the reservation part (``taken_r`` into ``deny_r``). With the reservation
  part and the copy as black boxes
  (``SYNTH_BLACKBOX="ins_reseq_resv ins_reseq_copy"``) the rest met with
  35.2 ps to spare at commit 86fde5a, before the lane choice left out the
  successor check. In the whole unit at commit 6559d88 the path from the slot
  table's read data through a chain's successor check to the lanes' read slots
  (``lane_slot``) missed by 73.8 ps, because that check also reaches every
  list, and the lane choice now leaves it out. With only the reservation part
  as a black box (``SYNTH_BLACKBOX=ins_reseq_resv``, commit 6089409, 41,372
  flop bits) the rest misses by 86.7 ps, from the registered pops
  (``pop_r``) through a chain's check and the lane choice into ``lane_slot``,
  and by 83.8 ps in the copy's read choice (``unread_r`` into
  ``issue_slot_r``). The worst slack moves by tens of picoseconds between runs
  on paths that a change did not touch, so these paths are at the edge in
  every run and are not met.
* Flops: 45,775 flop bits in the unit, against a share of 22,000. The copy's
  cell window holds 8,192 of them (32 cells of data) and its cell fields 2,176,
  the skid FIFOs 5,976, the list head fields 7,552 and the head slots 4,608,
  the posted windows 2,048 and the reservation part about 4,600. The window
  and the skids are written by four lanes and read by four in a cycle, and
  each lane's share is below the 4 kbit at which the RAM wrappers use macros,
  so moving them needs a copy that reads cells in order from the cell buffer
  straight to the output, which is not built.
* A stream that alternates between two lists, as over two planes, reaches
  0.67 TLPs a cycle: its list that was popped in the cycle before is left out
  of the commit stage for one cycle, and its chain finds the stream's number
  after next. Over four planes it reaches 1.00.
* Two releases of one cycle must read different banks of the slot table, and
  the copy queue fills now and then, so four one-list streams on two queues
  drain at 1.88 TLPs a cycle, not 2 (``test_four_lists_two_a_cycle``), and
  the drain of held 1-cell writes in ``test_latency_and_rate`` gives 1.78,
  against 1.83 with a copy of each table per plane and lane. The lanes are
  given their queues without regard to banks.
* The skid bypass puts a plane's cell valid into the cell buffer's write
  placement in the cycle the cell arrives. That path is timed only with the
  unit constraints, not at the top level.
* In ``test_large_tlp_not_starved`` the worst grant-to-release time of a
  9-cell write is 367 cycles at commit 3e66d25, against the 396 that the test
  allows. The margin was not analysed.
* A posted head whose number ``F`` reaches by a move of two or more becomes
  eligible a cycle late.
* An IDO write passes only if ``F`` has reached its ID barrier when it
  arrives. With ``F`` held back, only the first write of each other ID class
  passes, and later writes of that class wait in order.
