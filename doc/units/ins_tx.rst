Port transmit unit (ins_tx)
===========================

``ins_tx`` is the last stage of an egress port. It takes the cells that the
reorder buffer releases, keeps them in an output queue until the link partner
has credits for them, and packs whole TLPs into 1024-bit beats for the port's
controller. It also sends the TLPs that the switch itself generates, collapses
INTx messages on the upstream port, and discards everything queued for a link
that goes down. There is one instance per port.

The unit is split into three modules in ``rtl/tx``: ``ins_tx`` (arrival,
queues, credits and the pick), ``ins_tx_queue`` (one class queue) and
``ins_tx_out`` (read window, packing, output register and UR entries).
``ins_tx_pkg`` holds their shared types. The file list must name
``ins_tx_pkg.sv`` before the other three.

Output queue
------------

Cells are stored in an ``ins_cellbuf`` of eight banks of 64 cells, 512 cells
in all. The cell buffer needs 198 of them held free at all times for its bank
placement (its margin for 8 banks of 64 and four writes), which leaves 314.
These are split into six queues, one per VC and class, and every queue owns a
fixed share:

========== ============= ====================== ===========
Class      Share (cells) Address ring (entries) Descriptors
========== ============= ====================== ===========
Posted     80            128                    32
Non-posted 24            32                     32
Completion 52            64                     32
========== ============= ====================== ===========

The shares of both VCs add up to 312 cells. A queue never takes cells from
another, so a class or a VC that has no link credits cannot block the others.
The shares are fixed because the reorder buffer counts the cells it has
released but not yet delivered for each queue separately. A shared pool could
therefore be promised to two queues at once.

``o_room[vc][cls]`` is the share less the cells the queue holds. It is never
more than the free descriptors less one, less the TLPs whose last cell is
still in the input register. It is computed from registers that
include every cell received up to the previous cycle. The reorder buffer must
never send a queue more cells than the room it saw less the cells it has sent
since. A cell is counted from the cycle it arrives until the cycle its data is
read out of the buffer.

Arriving cells are registered and written to the buffer in the next cycle.
Each queue keeps the addresses of its cells in arrival order in a ring, and
one descriptor per TLP, pushed in the cycle the TLP's last cell is written. The
descriptor holds the source port, the RO bit, the cell and dword counts, the
data credits taken from the header, the posted count described under
ordering, and the INTx fields.

Picking TLPs
------------

Every cycle the pick stage chooses the next TLP, or the next two TLPs of one
queue, and hands them to the output stage. The choice is made in this order:

1. A queue whose head must be discarded after a link fall (see below).
2. A local TLP from ``ins_cfg`` or ``ins_cong`` whose credits are available.
   Each input has a holding register. Its ready is high while the register is
   empty, so an input takes one TLP every other cycle at most. The two
   registers take turns when both hold a TLP.
3. The head of a class queue, chosen as described next.

A queue head is ready when its link credits are available, it has met its
ordering condition and the link is up. The VC is chosen by weighted round
robin. A VC keeps its turn for twice its weight in TLPs
(``i_cfg.vc_weight``, where 0 counts as 1) or until it has nothing ready.
Within the VC, the ready classes are served round robin, so a posted TLP never
waits for non-posted or completion credits.

A second TLP of the same queue goes in the same cycle when it is ready too,
the credits cover both, the VC's turn has two TLPs left, and neither TLP is an
INTx message on the upstream port. This gives two TLPs a cycle for small TLPs.

Ordering between classes
------------------------

Within a queue TLPs leave in arrival order. Between the classes of one VC,
every NP and CPL TLP waits for the posted TLPs of its VC that arrived before it.
Each NP and CPL descriptor records the number of posted TLPs of its VC that
had arrived before it, counted in lane order within a cycle. A posted TLP has
left when it is picked, whether it is sent, dropped by INTx collapse or
discarded. A completion with RO set is exempt. Posted TLPs never wait.

The comparison cannot alias, however long NP or CPL credits stay at zero. In
each NP and CPL queue a walk pointer moves over the descriptors in order, one
a cycle, and marks every descriptor whose earlier posted TLPs have all left.
A marked descriptor stays marked. The posted count of a descriptor is never
more than 32 ahead of the count of posted TLPs left when it arrives, and the
walk reaches it within 32 cycles of its earlier neighbours being marked, so
the 10-bit difference stays far below its sign bit.

Credit gate
-----------

The link partner's limits come in on ``i_fc_*_limit`` per VC and type. A TLP
of class c needs one header credit and the data credits of its payload (the
Length field rounded up to 4 dwords, zero without data). It may be picked
when, for both its header and its data type, either the infinite flag is set
or

   (limit - (consumed + needed)) mod 2^N <= 2^(N-1)

with N = 8 for headers and 12 for data, as in the base specification. The
consumed counts are charged when the TLP is picked. Every rising edge of
``i_link_up`` clears them, and the limits in force then are the new ones. A
pair is checked and charged as one TLP with two headers and the sum of the
data credits. Local TLPs are charged to the VC of traffic class 0
(``i_cfg.tc_vc[0]``).

INTx on the upstream port
-------------------------

On the port whose number equals ``i_cfg.upstream_port``, every
Assert_INTx and Deassert_INTx message in a posted queue is handled when it is
picked, which is its leaving order. The unit keeps one virtual wire per source
port and pin. The message's pin is swizzled by its source port number, which
is the downstream bridge's device number:

   upstream pin = (pin + source port) mod 4

The wire of the source port and pin is set or cleared. The upstream pin is
the OR of every wire that swizzles to it. If that OR changes, the message is
sent with its message code rewritten to the upstream pin (Assert_INTA is
0x20, Deassert_INTA is 0x24). If it does not change, the message is dropped
without taking credits and without counting as a drop. The wires are cleared
only by the core reset. A message discarded after a link fall does not change
them. On every other port INTx messages leave unchanged.

Output stage
------------

The output stage holds a window of 32 cell places in leaving order. Each
cycle it takes up to four cells of the current pick. Reader l of the cell
buffer serves banks 2l and 2l+1, and asks each cycle for the oldest cell in
the window that still needs a read from those banks, so two readers never meet
on a bank. A read that loses its bank to a write is presented again in a later
cycle. A cell is freed in the buffer when its data returns.

Beats are formed from the oldest cells. A segment carries up to two cells of
one TLP, and a TLP starts only at a segment. A beat is sent when its first
segment is complete and, if that TLP continues, its second segment carries the
continuation. Otherwise the second segment carries the start of the next TLP
when its cells are ready, or nothing. A TLP that starts in segment 1 continues
in segment 0 of the next beat. ``o_tx_eop_dw`` is (dwords - 1) mod 16 of the
ending TLP. The beat sits in an output register and is held until
``i_tx_ready`` is high. ``o_tx_valid`` is low while the link is down.

Link down
---------

When ``i_link_up`` falls, every TLP then in a queue, in the output stage or in
the output register is discarded, and so is every TLP whose last cell arrives
while the link is down. Room is still reported, so the reorder buffer keeps
draining. A TLP that had already started on the link is cut there. Every
discarded non-posted request is queued for ``o_ur`` with its source port and
its first cell, so that ``ins_cfg`` completes it with UR. When the four-entry
UR queue is full, discarding stops until it drains. Local TLPs offered while
the link is down are accepted and dropped. Every discarded TLP counts as one
drop in ``o_stat``, except INTx messages dropped by collapse.

TLPs that arrive after the link comes back up are sent with the new credits,
even while older TLPs are still being discarded.

Depth and statistics
--------------------

``o_depth[vc]`` is the number of cells that the VC's three queues hold.
``o_stat`` is registered and counts the previous cycle: ``tlps`` is the
number of TLP starts in the beat accepted, ``dwords`` the dwords it carried,
and ``drops`` the discarded TLPs. Drops beyond three in a cycle are carried
into later cycles.

Ports
-----

======================= ===== ===================================================
Port                    Dir   Description
======================= ===== ===================================================
``i_port_id``           in    This port's number
``i_cfg``               in    Upstream port, TC0 mapping and VC weights are read
``i_cell[4]``           in    Cells from the reorder buffer, no backpressure
``o_room[vc][cls]``     out   Cells each queue can still take
``i_local_cfg``         in    One-cell TLP from ``ins_cfg``, valid/ready
``i_local_cong``        in    One-cell TLP from ``ins_cong``, valid/ready
``o_tx_*``              out   Beat to the controller, valid/ready with
                              ``i_tx_ready``
``i_link_up``           in    Data link layer up
``i_fc_*_limit[vc]``    in    Partner's credit limits, 8-bit header, 12-bit data
``i_fc_*_inf``          in    Infinite credits per VC and type
``o_ur``                out   Discarded NP request for UR, valid/ready with
                              ``i_ur_ready``
``o_depth[vc]``         out   Cells held per VC
``o_stat``              out   TLPs, dwords and drops of the previous cycle
======================= ===== ===================================================

Timing
------

An idle unit puts the first beat of a TLP on ``o_tx_*`` six cycles after its
first cell arrives. The input register, the buffer write and the pick take
three cycles, and the window and the read two more. Cells returning from the
buffer are packed in the cycle they arrive, so the output register adds one. The settings are registered, so a change of
``i_cfg`` takes effect one cycle later.

Assertions
----------

==================== =================================================
Label                Property
==================== =================================================
a_share_kept         No queue holds more cells than its share
a_space_held         All queues together hold at most 314 cells
a_pair_from_queue    A pair is only picked from a queue
a_ur_stable          ``o_ur`` holds its entry until taken
a_local_cfg_stable   A local TLP is held until taken
a_window_no_overflow The read window never takes more than 32 cells
a_pop_fetched        Only read cells are packed
a_ur_no_overflow     The UR queue is never pushed when full
a_tx_hold            A beat not taken stays on ``o_tx_data``
a_data_after_grant   Read data only follows a granted read
a_ring_no_overflow   A queue's address ring never overflows (per queue)
a_desc_no_overflow   A queue's descriptor list never overflows
a_met_in_queue       Marked descriptors are queued descriptors
a_walk_position      The walk position is the head plus the marked count
a_stale_in_queue     Descriptors marked for discard are queued
==================== =================================================

Verification
------------

The unit test is in ``dv/units/tx``. Its harness ``tb_tx`` flattens the ports.
A Python model stands in for the reorder buffer: it releases each TLP only
after the posted TLPs of its VC pushed before it, and only into the room
reported. The checker rebuilds every TLP from the beats and checks that it is
unaltered, leaves once, keeps its queue order, leaves after the posted TLPs
that arrived before it (unless it is a completion with RO), and never overruns
a credit limit. INTx messages are checked against a model of the wires and the
collapse in queue order. After a link fall it checks that every TLP not sent
was discarded, that the UR entries are exactly the discarded requests, and
that the drop count matches.

``make test`` runs every test on the simulator and on Verilator at seed 1, and
all pass on both.

============================ ============================================================
Test                         What it covers
============================ ============================================================
``mixed_traffic``            Random classes, VCs and sizes, slow credits, 40%
                             backpressure, a reset in mid-traffic and traffic in the
                             first cycle after it
``packing_two_per_beat``     One-cell TLPs behind backpressure, 99 of 101 beats carry two
``credit_throttle_per_type`` Without NP header credits only reads stop. A posted data
                             limit lets exactly five 16-dword writes through
``infinite_credits``         Zero limits with infinite flags, then one finite type
``write_burst_then_read``    Sixteen 256-byte writes, a read and a completion, with
                             posted credits returned one at a time
``np_starved_posted_flood``  NP credits at zero while 4,200 posted TLPs pass, then every
                             read leaves
``ro_completion_passes``     A completion with RO passes writes stuck on credits, one
                             without RO does not
``intx_collapse_upstream``   Two ports on one upstream pin, one behind a write burst, and
                             300 random messages and writes
``intx_passes_downstream``   INTx messages leave unchanged on another port
``local_priority``           Local TLPs pass a queued backlog, and wait for credits
``vc_weights``               Weights 3 and 1 give VC0 75% of the TLPs
``link_down_and_up``         A fall with full queues, arrivals and a local TLP while
                             down, UR backpressure, a rise with new credits, and a one-
                             cycle flap
``throughput``               Rates below
============================ ============================================================

Rates measured by ``throughput`` with ``make test``, open credits and no
backpressure:

============================ ================== =========================
Traffic                      Measured           Needed
============================ ================== =========================
256-byte writes              0.290 TLPs a cycle 0.281 (line rate)
One-cell reads, both VCs     2.0 TLPs a cycle   2 TLPs a cycle
============================ ================== =========================

Limitations
-----------

* The first beat leaves six cycles after the first cell arrives, two more
  than the four cycles the latency budget gives this unit.
* 256-byte writes leave at 0.290 TLPs a cycle, 3% above line rate. Reads lose
  their bank to writes often enough that this margin is thin.
* Only two TLPs of the same queue go in one cycle. Two one-cell TLPs of
  different queues take two cycles.
* The VC weights count TLPs, not bytes.
* The virtual INTx wires are kept across link falls of the upstream port.
* The shares are fixed at design time, so a VC that carries no traffic keeps
  its share unused.
