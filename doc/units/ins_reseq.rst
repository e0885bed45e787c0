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

The unit is built from four parts, one module each:

=================== =========================================================
Module              Contents
=================== =========================================================
``ins_reseq``       Plane cell registers, cell buffer, cell links, depth and
                    sampling, and the connections between the parts
``ins_reseq_resv``  Reservation accounting and the grant or deny decision
``ins_reseq_order`` TLP table, per-plane lists, frontier, release rules and
                    the release arbiter
``ins_reseq_copy``  Copy queue, reorder window, buffer reads, frees and the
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
Placement margin ``(P-1)*64 + 8 - P + 2`` 198    72    Free cells held back
                                                       for the cell buffer,
                                                       ``P`` planes
Source floor     16 per source            256    64    Cells reserved for the
                                                       sources
Shared pool      ``min(256, 512 -         58     256   Cells any source may
                 margin - floors)``                    take
Data class cap   see Reservations         13     63    Shared cells per VC for
                                                       posted and for CPL
NP class cap     largest NP TLP           2      2     Shared cells per VC for
                                                       NP
Window           64                       64     64    Sequence numbers past
                                                       the next release
================ ======================== ====== ===== =======================

The shared pool at full size is 58 cells, not 256, because the bank placement
margin of the cell buffer must come out of it. The cell buffer's specification
proves the margin.

Ports
-----

================= ====== ======================================================
Port              Dir    Meaning
================= ====== ======================================================
``i_port_id``     in     This egress port, a constant
``i_resv_req[i]`` in     Reservation request of ingress ``i``, at most one a
                         cycle
``o_resv_rsp[i]`` out    Answer to the request of three cycles earlier
``i_cell[k]``     in     Cells of plane ``k``, one TLP at a time, no ready
``i_tx_room``     in     Free cells of each ``ins_tx`` (VC, class) queue,
                         counting every cell received up to the cycle before
``o_tx_cell[j]``  out    Up to four cells a cycle, lane 0 first, in order
``o_depth[vc]``   out    Cells held for the VC: written and not yet sent
``o_sample``      out    Source, VC and requester ID of one arriving request
================= ====== ======================================================

Reservations
------------

A request that arrives in cycle ``t`` is registered and decided in cycle
``t+1``, and its answer is driven in cycle ``t+3``, echoing the VC, class and
sequence number. Requests from all sixteen sources are decided in the same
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
4. Otherwise it is a shared candidate. At most two candidates a cycle are
   tried, round-robin from the source after the last first pick. A candidate
   is granted from the shared pool (``pool`` 1) if the pool and its (VC,
   class) cap both have room for it after the cells held for claimants.
   Candidates that are not tried are denied. Claimants get no priority among
   the candidates. Their space is held for them, and a claimant that cannot
   fit yet must not take every try from requests of other classes that would
   fit.

Every deny of step 2, 3 or 4 sets the stream's deny state to the denied
sequence number. A grant clears it. The ingress must drop its later
outstanding requests of the stream and repeat the denied one with ``retry``
set, so the grants of a stream are always in sequence order.

The claimant rule keeps small TLPs from starving a large one. The first
candidate of a (VC, class) that is tried and does not fit becomes that class's
claimant, recorded as source, sequence number and cell count. While a claimant
is recorded, every other shared grant must leave room for the cells of all
claimants in the pool and for its own class's claimant under the cap. The
claimant itself is checked without its own reservation. The claimant is
cleared when its request is granted, from either pool.

The caps are chosen so that every (VC, class) can always get room for its
largest TLP, whatever the other five hold. Each class may be blocked for ever
downstream (NP credits held at zero, say) and so keep its cells, and the floor
does not help, because held reads can fill a source's floor. So for each class
the other five caps plus that class's largest TLP must fit in the shared pool.
With ``S`` shared cells, an NP cap of 2 (the largest NP TLP is 2 cells) and a
9-cell largest posted or completion TLP, the data class cap is
``min((S - 13) / 3, (S - 4) / 4)``, rounded down. An NP TLP of more than 2
cells can only be granted from its source's floor.

Space goes back to the pool that the grant named when the last cell of the
TLP has been sent to ``ins_tx`` and freed, not at release. The sum of floors
and shared pool is 512 less the placement margin, so the cell buffer always
holds at least the margin free and every plane finds a bank for its cell.

The unit also counts outstanding TLPs per stream (granted and not released).
The window keeps this at 64 or fewer, and an assertion checks it.

Arrival
-------

Cells from the planes are registered and written to the cell buffer in the
next cycle, one per plane, and never wait. The buffer allocates the address in
the same cycle. The unit links each cell to the next cell of its TLP and
calls the TLP by the address of its first cell (its slot). When the last cell
is written the TLP is complete, and in the following cycle its metadata is
stored in the TLP table and it joins one list:

=========== ================================================================
List        TLPs
=========== ================================================================
Posted      Posted TLPs that must wait for ``F``
Early       Posted TLPs that may leave on arrival
NP          Non-posted requests
CPL         Completions
=========== ================================================================

There is one list of each kind per source, VC and plane, in arrival order. A
plane delivers the TLPs of one stream in sequence order, so the next TLP of a
stream is always at the head of one of its lists. A posted TLP joins the early
list if it has RO set, or if it has IDO set and ``F`` has reached its ID
barrier at arrival.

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

A barrier is met once ``F`` has reached it. The compare is made when the TLP
arrives and in every cycle at each list head, and a met result is latched in
the TLP table and the head. That alone is not enough, because ``F`` can run
2,048 or more past a barrier while the TLP waits behind another TLP of its
list or on a plane, and the 12-bit compare then reads "not met". The unit
therefore also keeps a barrier checkpoint per source and VC, as the ordering
model specification decides (section Findings):

================= ===== =====================================================
Register          Width Meaning
================= ===== =====================================================
``cp_posted``     12    Next posted number to grant when the checkpoint was
                        taken
``cp_seq[cls]``   12    Next NP or CPL number to grant when it was taken
``met_upto[cls]`` 12    Every NP or CPL TLP of the stream below this number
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
barrier is at most ``cp_posted``. The compares cannot wrap: ``cp_posted`` is
never more than 64 ahead of ``F``, because the window holds grants to 64 past
``F``, and ``met_upto`` lies within 64 of the next number to release. A
checkpoint closes as soon as the posted TLPs granted before it have all been
released, so a TLP held anywhere, for any time, is covered by the second
checkpoint after its grant. Note that the 12-bit compare of a barrier can only
err towards "not met", because a barrier is never more than 64 ahead of ``F``.

Release arbitration
-------------------

Each ``ins_tx`` queue (VC, class) has an arbiter. Each source offers its
eligible head for that queue: for posted, the in-order head if there is one,
otherwise an early head chosen round-robin over the planes. The arbiter picks
a source round-robin and then holds that choice until the queue has room for
the whole TLP, so a large TLP cannot be starved by small ones. Room is
``i_tx_room`` less the cells released to that queue and not yet sent.

Up to two queues release a TLP in a cycle, chosen round-robin over the six
queues, and only while the copy queue has space. A queue releases at most one
TLP a cycle. In the cycle after a release, the TLP leaves its list, the next
head is loaded from the TLP table and the TLP goes to the copy queue.

Copy to ins_tx
--------------

The copy queue holds up to eight released TLPs. Each cycle the cells of its
two oldest TLPs are laid out in order, up to four, and appended to a reorder
window of 32 cells. Up to four reads a cycle go to the oldest cells in the
window that have not been read, at most one per bank. Writes take their banks
first, and a read that is not granted is tried again. The oldest cells whose
data has arrived are sent to ``ins_tx``, up to four a cycle and in order, with
the TLP's metadata on every cell. A sent cell is freed in the same cycle, and
the reservation of a TLP is returned when its last cell is sent.

Depth and sampling
------------------

``o_depth[vc]`` counts cells written and not yet sent, per VC. ``o_sample`` is
registered. It shows the source, VC and requester ID (bits 63:48 of the first
cell, header DW1) of the first cell of a posted or non-posted TLP that was
written in the cycle before, taking the lowest plane when several arrive.

Reset
-----

``i_rst_n`` clears the accounting, deny states, claimants, lists, frontiers,
the copy queue and window, and the cell buffer's free lists. TLPs in the
buffer are lost, which is the core reset's meaning for the whole switch. From
the first cycle after reset a request is answered and a cell is accepted.

Assertions
----------

=============================== ============================================
Label                           Property
=============================== ============================================
``a_floor_limit``               A source floor never exceeds 16 cells
``a_shared_limit``              The shared pool never exceeds its size
``a_class_cap``                 No (VC, class) exceeds its cap
``a_window_limit``              A stream never has more than 64 outstanding
``a_two_shared_grants``         At most two shared grants a cycle
``a_two_releases``              At most two releases a cycle
``a_room_kept``                 Cells in flight to a queue stay bounded
``a_commit_stays_eligible``     A held choice stays eligible until released
``a_slot_free_on_arrival``      A completed TLP's slot is not in use
``a_cell_for_this_port``        Every cell is addressed to this egress
``a_cells_fit_buffer``          The buffer has a free cell for every write
``a_read_data_follows_grant``   Read data arrives one cycle after each grant
``a_read_lands_in_window``      Read data goes to a waiting window entry
``a_queue_no_overflow``         The copy queue never overflows
``a_window_no_overflow``        The reorder window never overflows
=============================== ============================================

Verification
------------

The testbench is in ``dv/units/reseq`` and runs the unit at 16 ports and 4
planes. It drives the reservation protocol of sixteen ingress ports as
the interface specification states it (in-order requests, up to four
outstanding per stream, retry after a deny, NP and CPL requests held back and
restamped at request). Granted TLPs cross randomly chosen planes with random
delays and gaps. Its model of the output queue checks that the room is never
exceeded. Its model of the release rules checks every TLP that leaves: no TLP
is lost, duplicated or altered, posted TLPs do not pass earlier posted TLPs
except by RO or by the ID barrier, NP and CPL leave in class order after
their barrier, and floors, shared pool and caps hold at every grant. Each test
also fails if the simulation log shows a failed design assertion.

========================================== ====================================
Test                                       What it covers
========================================== ====================================
``test_latency_and_rate``                  Idle latency, and release rate when
                                           a full buffer drains
``test_random_traffic``                    1,500 random TLPs from every source,
                                           all classes, RO and IDO, tightening
                                           room
``test_out_of_order_planes``               Long uneven plane delays and gaps
``test_ro_passes_stuck_write``             A write held on a stalled plane
                                           while RO writes pass and the window
                                           stops at 64
``test_ido_passes_stuck_write``            The same with IDO writes of seven
                                           other ID classes
``test_barrier_latched_far_behind``        Three reads held by a full NP queue
                                           while ``F`` runs 3,100 past, two of
                                           them not at their list head
``test_barrier_of_read_held_on_plane``     A read granted with no posted write
                                           outstanding waits on a stalled
                                           plane while ``F`` runs 2,200 past
                                           its barrier, then must leave
``test_sequence_wrap``                     4,400 posted and 2,200 completions
                                           of one domain over every plane
``test_near_full_banks``                   Every floor and the shared pool
                                           filled, then released in bursts
                                           while planes deliver
``test_reservation_rules``                 Floor, shared pool, cap, claimant
                                           and deny-retry answers checked one
                                           by one
``test_large_tlp_not_starved``             9-cell writes among 1-cell writes
                                           into a 12-cell queue
``test_claimant_keeps_large_write_moving`` A source floor full of held reads
                                           while 1-cell writes flood the pool
``test_reset_mid_traffic``                 Reset with TLPs in every stage, then
                                           new traffic from the first cycle
                                           after
========================================== ====================================

All thirteen pass on the simulator and on Verilator at seed 1 (``make test``).
The same tests also run at 4 ports and 2 planes with ``RESEQ_PORTS=4
RESEQ_PLANES=2`` in the environment and ``-GNUM_PORTS=4 -GNUM_PLANES=2`` as
extra arguments of ``tools/cocotb_sim.sh``. There all thirteen pass on the
simulator and on Verilator at seed 1. That run first showed that claimants
tried first could starve other classes, which led to the round-robin rule
above. ``make test`` does not run this size.

To check that the tests can see faults, deliberate test bugs were applied one
at a time to a copy of the RTL, never to the RTL itself, and the suite was
run on the simulator at seed 1. The runs used the RTL just before the
round-robin try of shared candidates, except the class-cap claimant row, which
was repeated after it:

=================================== ==========================================
Deliberate test bug                 Tests that failed
=================================== ==========================================
No mask of a list being popped      Random traffic, RO and IDO passing, wrap,
                                    reset
Claimant not held back under the    ``test_claimant_keeps_large_write_moving``
class cap
Claimant not held back in the pool  None (see below)
No hold of the queue's choice       ``test_large_tlp_not_starved``
No window deny                      ``test_ro_passes_stuck_write``
No deny state after a deny          Ten of the thirteen
NP ignores its barrier and the      Random traffic, planes, reset
checkpoint
No barrier checkpoint               ``test_barrier_latched_far_behind``,
                                    ``test_barrier_of_read_held_on_plane``
=================================== ==========================================

The fault that drops the claimants' cells from the pool check survives, and
it cannot change a decision. A claimant that fits under its class cap always
fits in the pool, because the other five caps plus its own class's cells stay
within the pool by the cap rule. The check is kept so that the claimant rule
does not depend on the cap sizes.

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
assertions for simulation. The proof is bounded at depth 8: two cycles of
reset and six cycles of operation. That is enough for up to three TLPs to
be released, and for a TLP to be released after a later TLP of its stream has
arrived on the other plane, but not for both of them. It passes in about
a minute on a loaded eight-core machine. A run at depth 9, one more cycle of
operation, also passed once and took ten minutes, so it is left out of the
script. Deeper bounds were not run, so the bound is short.
``a_release_in_time`` cannot be reached within that depth and is checked in
simulation only.

The random simulation run, ``sim_reseq_order`` with ``dv/formal/reseq/sim.f``,
uses 12-bit sequence numbers and releases 11,716 TLPs in 20,000 cycles. It
passes on the simulator at seed 1, and at seed 2 with ``-D PROGRESS``. Before
the barrier checkpoint was added it failed, as it should, on the deliberate
test bug in which NP ignores its barrier.

Measured figures
----------------

From ``test_latency_and_rate`` at seed 1 (``make test``):

========================================== ========== ======================
Figure                                     Measured   Budget or target
========================================== ========== ======================
Last cell in to first cell out, idle       8 cycles   8 (write 3, release 2,
                                                      copy 3)
Release rate, 1-cell TLPs, full buffer     1.75 a     2 TLPs a cycle
                                           cycle
Copy rate, 9-cell TLPs, full buffer        3.24 cells 4 cells a cycle
                                           a cycle
Throughput, 9-cell writes on all planes    2.56 cells Line rate 2.53 cells a
                                           a cycle    cycle
========================================== ========== ======================

The copy rate includes the idle latency of the first TLP. With 9-cell writes
offered on every plane, 2.54 cells a cycle get in, because the reservations
limit them: a 16-cell floor holds one 9-cell TLP, the shared pool is 58 cells
and each data class may hold 13 of them.

Known limitations
-----------------

* Release reaches 1.75 TLPs a cycle for 1-cell TLPs against the target of two,
  and one (VC, class) queue releases at most one TLP a cycle.
* Throughput at full size is bounded by the reservations, which total 314
  cells because the placement margin takes 198 of the 512. With 9-cell writes
  from every source it is just above line rate, with little margin.
* An IDO write passes only if ``F`` has reached its ID barrier when it
  arrives. With ``F`` held back, only the first write of each other ID class
  passes, and later writes of that class wait in order.
* The TLP table, lists and list heads are flops (about 60 bits per slot for
  512 slots, and 49 bits for each of 512 lists at full size). A trial
  synthesis of the unit alone at full size and at the slow corner gave 566,205
  cells with 77,399 registers and missed the 2.5 ns clock by about 7 ns. Its
  worst path runs from the copy window through the read selection to the
  buffer address. The read selection and the release decision (eligibility of
  every head, queue arbiters, room check and the two-of-six pick, all in one
  cycle) must be pipelined before layout. The trial is not a make target.
