Plane balancer (ins_bal)
========================

The balancer binds every reserved TLP to a crossbar plane. It keeps a mapping
table with one row per bucket, answers two lookups a cycle for every ingress,
profiles the bytes of every bucket over a window and spreads the hottest
buckets over more planes. It also owns the plane states, so that a plane is
removed from service only when nothing bound to it is left in the switch.

The row and profiler design follows the mapper and runtime profiler of
*Skew-Oblivious Data Routing for Data Intensive Applications on FPGAs with
HLS*, section Skew-oblivious Data Routing Architecture, Design Details. Planes
take the place of the secondary processing elements there.

Ports
-----

=============================== ===== ===================================================
Port                            Dir   Meaning
=============================== ===== ===================================================
``i_cfg``                       in    ``plane_enable``, ``vc_adaptive``, ``prof_window``,
                                      ``tolerance`` and ``pair_limit`` are used, each
                                      through a register (see Settings)
``i_req[p][l]``                 in    Lookup of lane ``l`` of ingress ``p``: bucket, egress, VC
``o_rsp[p][l]``                 out   Plane of the lookup made two cycles earlier
``i_prof[p][l]``                in    Bucket and byte count of a TLP accepted by ``ins_rx``
``i_bind_pending[p][k]``        in    ``ins_seq`` of port ``p`` holds an answer naming plane ``k``
``i_ready_empty[p][k]``         in    The ingress buffer of port ``p`` holds nothing for plane ``k``
``i_plane_idle[k]``             in    Plane ``k`` is idle
``i_congested[k][e]``           in    Plane ``k`` is flagged congested toward egress ``e``
``o_plane_enable[k]``           out   Low only while plane ``k`` is DISABLED
``o_plane_state[k]``            out   ACTIVE, DRAINING or DISABLED
``o_plane_disabled_event[k]``   out   One-cycle pulse when plane ``k`` becomes DISABLED
``o_disable_refused_event``     out   One-cycle pulse when a disable is refused
=============================== ===== ===================================================

Settings
--------

The balancer registers the five settings it reads before any logic uses them,
because the lookup and profiler paths behind them fill the cycle. A change of a
setting therefore acts one cycle after it appears on ``i_cfg``. In this document
"the cycle the bit is seen" is that later cycle. The one exception is the return
of a plane to service, which follows ``plane_enable`` as it appears, so that
``PLANE_STATE`` shows the plane active at once. The registers also load during
reset, so they hold the settings when reset ends.

Mapping table
-------------

The table has 256 rows, a group of ``G = 256 / NUM_PORTS`` rows per ingress.
Ingress ``p`` looks up only the rows ``p * G`` to ``p * G + G - 1``, by the low
bits ``h`` of the bucket. A row holds a fill count (1 to ``NUM_PLANES``), up to
``NUM_PLANES - 1`` plane numbers that the planner attached, and a round-robin
pointer.

Entry 0 of every row is its primary plane. It is not stored in the row but
taken from a register of the ``G`` primaries, which is loaded every cycle with
``enabled[h mod n]`` for the planes that will accept in the following cycle, where ``enabled`` lists the accepting planes in ascending
order and ``n`` is their number. The modulo by 3 is a constant table in the RTL,
and the other plane counts use bit slices. With ``h = (egress - ingress - 1) mod
NUM_PORTS`` every ingress therefore splits its ``NUM_PORTS - 1`` destinations
over the accepting planes within one of each other (5, 5 and 5 on three
planes). Primaries follow the enables in the same cycle as the lookups stop
choosing a plane.

A plane *accepts* when it will be ACTIVE in the next cycle. A lookup chooses its
plane in the cycle before its answer and only among accepting planes, so an
answer never names a plane that is not ACTIVE in the cycle it is given. The
accepting set is held in a register, loaded a cycle ahead from the next plane
states and the next settings, so that the lookup path starts at flops.

Lookups
-------

A lookup presented in cycle t is answered in cycle t+2 (``BAL_LATENCY``). The
request is registered in cycle t, the plane is chosen in cycle t+1 and the
answer is registered.

For a VC whose bit in ``vc_adaptive`` is clear (pinned), the answer is the
primary plane.

For an adaptive VC the answer is chosen round-robin over the entries of the
row below its fill count:

#. An entry is usable when its plane accepts and is not flagged congested
   toward the lookup's egress. If every accepting entry is flagged, every
   accepting entry is usable.
#. The search starts at the row's pointer, or at entry 0 if the pointer is at
   or past the fill count, and takes the first usable entry.
#. The pointer moves to one past the chosen entry.

When both lanes of one ingress look up the same row in a cycle, lane 1 starts
where lane 0 left the pointer, so the two answers rotate as two lookups in a
row would. Each row belongs to one ingress, so its pointer is that ingress's
own.

Profiler and planner
--------------------

The profiler adds the byte count of every ``i_prof`` entry to its bucket's
24-bit counter, which saturates. A window is ``prof_window`` cycles. At its last
cycle the counts are loaded as the shares of the planner, the counters start
the next window, and every row's fill count returns to one in that cycle. A
window of zero stops the profiler, and every row keeps its primary alone.
The bytes are added into the low ten bits of the counter, and their carry
reaches the high bits a cycle later, because the byte counts arrive too late
in the cycle for a 24-bit sum. The parts are joined and saturated where the
shares load, so a share is the exact saturated sum of its window.

The planner then works greedily on the shares, one step at a time:

#. A pipelined maximum tree over the 256 shares, one level a stage and eight
   stages, gives the largest share and its bucket. Ties go to the lower bucket.
   Two levels a stage missed the 2.5 ns clock, because each level is a 24-bit
   compare followed by a select.
#. Planning stops when that share is no more than the threshold
   ``tolerance * prof_window / 2`` bytes, or when ``pair_limit`` pairs have been
   written in this window. ``tolerance`` is thus in half-bytes a cycle, and its
   reset value of 16 is 8 bytes a cycle. A bucket that its row holds to one
   plane port measures about 30 bytes a cycle with 9-cell TLPs. Half of its
   count must stay above the threshold, so that it is given the three planes
   that line rate needs and not two, also when its traffic started halfway
   through the window. A domain of uniform traffic at line rate carries about
   5 bytes a cycle and is not spread.
#. If the bucket's row already holds as many planes as accept, its share is set
   to zero and no pair is written.
#. Otherwise the next accepting plane after the row's last entry, in plane
   order and wrapping, is written into the row at its fill count, and the fill
   count is incremented. The bucket's share is multiplied by ``f / (f + 1)``,
   where ``f`` is the old fill count: by 1/2, by 171/256 and by 3/4.
#. The next step waits until the tree has seen the new share, so a step takes
   ten cycles and at most one pair is written a cycle. The root of the tree,
   the fill count of its row and the two halves of the share's product by 171
   are registered in the cycle before each decision, because the row read,
   the product and the share write do not fit one cycle together. The tree
   root has settled by then and holds through the decision, so the extra
   stage does not lengthen a step.

A plan change needs no drain, because TLPs already bound to a plane that left
their row still cross it and the reorder buffer restores their order.

Plane states
------------

Every plane is ACTIVE after reset. Clearing its bit of ``plane_enable`` moves an
ACTIVE plane to DRAINING in the next cycle, and lookups stop choosing it in the
cycle the bit is seen low. A DRAINING plane becomes DISABLED once, for
``DRAIN_HOLD`` (4) consecutive cycles in DRAINING, all of these hold:

- no lookup answer for the plane is on ``o_rsp``,
- no ``i_bind_pending`` bit for the plane is set,
- every ``i_ready_empty`` bit for the plane is set,
- ``i_plane_idle`` for the plane is set.

``o_plane_disabled_event`` pulses in the first DISABLED cycle. Setting the
enable bit returns a DRAINING or DISABLED plane to ACTIVE in the next cycle,
counted from the cycle the bit appears on ``i_cfg``. Lookups choose such a plane
from the cycle after it is ACTIVE, because the accepting set is decided a cycle
ahead and the return cannot be known then.

A request that would leave no plane ACTIVE is refused. If every ACTIVE plane
has its enable bit clear, the lowest-numbered of them stays ACTIVE, and
``o_disable_refused_event`` pulses once, in the cycle after. The refusal is
remembered while that plane's enable stays clear, so it is not reported again.
The plane drains as soon as another plane is ACTIVE.

Verification
------------

The testbench in ``dv/units/bal`` checks every answer, plane state and event in
every cycle against a model of the rules above, with 16 ports and four planes.
The model also stands in for ``ins_seq``, the ingress buffers and the planes:
every answer becomes a bound TLP that raises ``i_bind_pending`` for 1 to 9
cycles, then keeps ``i_ready_empty`` low and the plane busy for random times.
The model computes the greedy plan from the bytes it offered, and checks rows
exactly once the plan has been written (150 cycles after the window end).

================================== ====================================================================
Test                               What it checks
================================== ====================================================================
``primaries_every_enable_pattern`` Pinned answers for all 256 buckets under all 16 enable patterns,
                                   and the even split of every ingress's destinations
``adaptive_rows``                  A plan of four hot buckets under a pair limit of 7, adaptive
                                   rotation and congestion skipping, then rows back to primaries
``hot_row_timing``                 Register reset values: a bucket at line rate gets every plane,
                                   background rows keep their primary
``graded_rows_plan``               Three hot buckets of graded load get the planes of the greedy
                                   plan under a pair limit of 4
``drain_every_offset``             A disable at every cycle offset from -2 to 6 across a lookup
                                   that binds to the plane, with binds held 1 and 6 cycles
``drain_random``                   Random enables under spread adaptive traffic and busy planes
``refusal``                        Disabling the last accepting plane is refused once
``reset_mid_traffic``              Resets with lookups, drains and a plan in progress
================================== ====================================================================

Figure measured by ``make test`` (seed 1): with the register reset values, a
bucket at line rate has every plane in its row 33 cycles after the window end.

``make test`` runs the full size. The same tests also pass at 4 ports and 2
planes when the parameters are passed to the simulator (``-GNUM_PORTS=4
-GNUM_PLANES=2``), which was run on Verilator.

The proof in ``dv/formal/bal`` (``make build/formal/bal.ok``) runs at 4 ports
and 2 planes over the plane states and the table, with any sequence of planner
writes and window clears, any lookups from each ingress's own group, and any
downstream behaviour that shows a bound TLP in a pending bind, a ready FIFO or
a busy plane. It runs in prove mode and is complete: the property-directed
engine proved all 34 assertions, with no depth bound, in 4 minutes 11 seconds
on one core. It proves the following.

=============================== ===============================================================
Property                        What holds
=============================== ===============================================================
Row fill                        The fill count of a row is 1 after reset and after every
                                window clear, and grows by one for each plan write that names
                                the row while it has room. No other write changes it, so a
                                cycle changes at most one pair of the table.
Row entries                     Every attached entry below the fill count is the plane of the
                                write that filled its position, until the next clear.
Round robin                     Each row's pointer, and every adaptive answer, follow the
                                lookup rules above, lane 1 continuing from lane 0 on a shared
                                row, and at least one entry of a looked-up row is usable.
Primaries                       Every pinned answer, and entry 0 of every adaptive search, is
                                ``enabled[h mod n]`` over the planes that accept in the cycle
                                of the choice.
Accepting set                   The accepting planes are the ACTIVE planes less those whose
                                enable is clear, save the one kept by a refusal, and never
                                none.
Answers                         An answer names a plane that is ACTIVE in the cycle it is given.
Drain                           A plane becomes DISABLED only after ``DRAIN_HOLD`` cycles in a
                                row with no answer for it on ``o_rsp``, no pending bind, empty
                                ready FIFOs and an idle plane. A DISABLED plane holds no bound
                                TLP and has its enable low.
=============================== ===============================================================

The table properties are proved for one row that the proof chooses freely and
keeps, so they hold for every row. A reference of that row, written from the
rules above, is compared with the table's own fill count, entries and pointer
in every cycle, which is what makes the induction close. The profiler and
planner are not part of the proof, so it does not show that the planner writes
the next accepting plane after a row's last one. With the answers on
``o_rsp`` taken out of the drain condition, a bounded run of 14 cycles still
passes, because lookups stop choosing a plane in the cycle before it becomes
DRAINING, so that term is redundant in this design. Three faults put into
copies of the RTL and of the reference were each found by a bounded run within
3 cycles of reset: a pointer that does not advance, a primary taken from the
wrong bit of ``h``, and a drain without the hold.

The same reference and checks run as concurrent assertions in the
simulator, bound into ``ins_bal_table`` (every row) and ``ins_bal_state`` by
``dv/formal/bal/ins_bal_bind.sv``, which ``dv/units/bal/files.f`` lists, so the
unit tests check them at 16 ports and four planes.
