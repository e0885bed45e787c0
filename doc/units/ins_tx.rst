Port transmit unit (ins_tx)
===========================

``ins_tx`` is the last stage of an egress port. It takes the cells that the
reorder buffer releases, keeps them in an output queue until the link partner
has credits for them, and packs whole TLPs into 1024-bit beats for the port's
controller. It also sends the TLPs that the switch itself generates, collapses
INTx messages on the upstream port, and discards everything queued for a link
that goes down. On the upstream port it gathers the downstream ports'
PME_TO_Ack messages and sends the switch's own. There is one instance per
port.

The unit is split into modules in ``rtl/tx``, one per file:

================== ==========================================================
Module             Contents
================== ==========================================================
``ins_tx``         Link state, settings, the cell store and the statistics
``ins_tx_write``   Cell ready, write skid, posted tags, room and depth
``ins_tx_queues``  The six class queues, header facts, posted counts, cell lists
``ins_tx_queue``   One class queue: descriptors and ordering walk
``ins_tx_sched``   Local TLPs, credit gate and the pick
``ins_tx_msg``     INTx wires and collapse, PME_TO_Ack rounds
``ins_tx_out``     Pick stage, read window, packing, output register, UR entries
``ins_tx_pkg``     Shared types, listed before the modules
================== ==========================================================

Output queue
------------

Cells are stored in the shared ``ins_cellbuf_wait``, eight single-port banks
of 64 cells, 512 cells in all. Its writes wait for a bank instead of relying
on a placement margin. Reads go first, except on a bank that a write has
waited two cycles for. Every one of the 512 cells can therefore be used.

The cells are split into six queues, one per VC and class, each with a cap:

========== =========== ===========
Class      Cap (cells) Descriptors
========== =========== ===========
Posted     128         20
Non-posted 64          20
Completion 64          20
========== =========== ===========

The caps of both VCs add up to the 512 cells of the store, so a queue never
takes cells that another needs, and a class or VC without link credits cannot
block the others. The caps are fixed because the reorder buffer counts the
cells it has released but not yet delivered for each queue separately. A
shared pool could therefore be promised to two queues at once.

``o_room[vc][cls]`` is the cap less the cells that the queue holds. The room
counts 16 of the queue's 20 descriptors and holds the other four back
(``TXQ_DESC_MARGIN``). While fewer than ``COPY_FLIGHT_TLPS`` (12) of the 16 are
free, the room is never more than the free descriptors, counted from the first
cell of each TLP. Each TLP that the reorder buffer releases against such a room
has a cell inside it, so the queue then never holds more than 16 TLPs.

With 12 or more free, only the cells bound the room, because the reorder
buffer never holds more than 12 released TLPs whose first cell it has not
handed over. It uses the room a cycle after it sees it, however. The first
cells taken in that cycle (up to four) free flight places that it can refill at
once while it still sees 12 descriptors free, so the queue can then hold
4 + 4 + 12 = 20 TLPs. The margin covers them (``a_tlps_kept``). A
cell counts from the cycle it is taken on ``i_cell``, including the time it
waits in the write skid, until the cycle its data is read out of the store.
The reorder buffer must never send a queue more cells than the room it saw
less the cells it has sent since.

Taking cells
------------

``o_cell_ready`` comes from a register. In a cycle in which it is high, every
valid cell on ``i_cell`` is taken. In a cycle in which it is low, none is
taken and the reorder buffer offers them again. It is high whenever the write
skid has room for four cells. The unit relies on the reorder buffer for these
rules:

* The cells of one TLP come in order.
* The first cells of TLPs come in release order, lower lane first within a
  cycle.
* The cells of the TLPs of one queue are not interleaved. TLPs of different
  queues may interleave.

Taken cells enter an eight-entry skid. Entry i is always offered on write port
i mod 4 of the store, and the four oldest entries are offered in every cycle.
A write that waits stays on its port with the same data until the store takes
it. The offers come from a register, so the store's bank arbitration starts
from flops. Entries leave the skid in arrival order, only once they and every
older entry have been written. Each leaving cell is registered with its store
address, and in the next cycle its address is added to its queue's open cell
list. As a cell is taken it is given its place in its TLP and the posted tag
and header facts of the TLP's first cell, so the queues need to carry nothing
from one lane to the next. The last cell of a TLP pushes the TLP's descriptor and writes its cell
list (see below).

A last cell also leaves the skid only when the cell list bank of its TLP has
room. Each of the two banks takes one list a cycle and can park one more for
the next cycle, in which the parked list is written first. A last cell is
given its bank when it is taken, from the parity of its queue's next
descriptor place, which alternates with every TLP of the queue. The skid
follows, per bank, whether a list is parked, and holds back a last cell that
would be the third list for its bank in a cycle. The cells behind it wait
with it, so the order is kept.

A TLP therefore reaches its queue, and can be picked, only when all its cells
are written, and TLPs reach the queues in release order whatever write waits.
A completion released after a posted TLP can never be queued ahead of it,
even if the posted TLP's last cell waits for a bank longer than the whole
completion.

Each queue keeps one descriptor per TLP, in RAM wrappers with four banks by
list place so that four TLPs can be appended and four read in a cycle. The
next four places fall one in each bank, so each bank's row comes from the
write pointer alone. The
descriptor holds what the pick reads: the RO bit, the cell count, the data
credits taken from the header and the posted tag described under ordering.
Only the posted queues hold the source port and the INTx and PME_TO_Ack
fields. Each queue keeps its head and the TLP behind it in registers, loaded
from the descriptor RAM, from the last cycle's write or from a write in the
same cycle, so a TLP that arrives in an empty queue can leave in the next
cycle. The descriptor tables are below 4,096 bits, so the wrapper builds them
from flops.

The addresses of a TLP's cells are kept in a cell list, one per descriptor
place, with the TLP's source port and dword count, the fields read only after
the pick. A list is 92 bits: nine 9-bit addresses, 7 bits of dwords and 4 of
source. The lists of all six queues share one table of 120 entries in two
banks by the parity of the place, 60 x 92 bits each, which the wrapper lays on
four ``fakeregfile_32x46`` macros a bank. A queue gathers the addresses of its
open TLP in eight registers and writes the whole list with the last cell, so
the table never needs a write mask. Two TLPs of one queue pushed in the same
cycle have places of different parity, and TLPs of different queues that meet
on a bank are parked or held in the skid as described above.

The 20 descriptors take five entries in each of the four banks, so list
places wrap at 20 and not at a power of two. The RAM wrapper reads such a
table through a view padded with zeros to eight words. The output window's
twelve places and the nine addresses of a cell list are read the same way, so
no read can pass the end of an array.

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
each of the two needs at most half of the data credits left, two header
credits are left, the VC's turn has two TLPs left, and neither TLP is an INTx
message or a PME_TO_Ack. This gives two TLPs a cycle for small TLPs. When data
credits are short, the two TLPs leave as singles.

Ordering between classes
------------------------

Within a queue TLPs leave in release order. Between the classes of one VC,
every NP and CPL TLP waits for the posted TLPs of its VC released before it.
The unit counts, per VC, the posted TLPs whose first cell it has taken. When
the first cell of an NP or CPL TLP is taken, the count at that moment,
including posted first cells on lower lanes of the same cycle, becomes the
TLP's posted tag. A posted TLP has left when it is picked, whether it is sent,
dropped by INTx collapse or discarded. The TLP may leave once the posted TLPs
of its VC that have left reach its tag. A completion with RO set is exempt.
Posted TLPs never wait.

The comparison cannot alias, however long NP or CPL credits stay at zero. In
each NP and CPL queue a walk pointer moves over the descriptors in order, one
a cycle, and marks every descriptor whose earlier posted TLPs have all left.
A marked descriptor stays marked. When a descriptor is queued, its tag is at
most the 20 posted descriptors of its queue plus the 8 skid cells ahead of the
posted TLPs that have left, and the walk reaches it within 20 cycles of its
earlier neighbours being marked, so the 10-bit difference stays far below its
sign bit. The walk reads a copy of the tags and RO bits, kept in its own RAM
wrappers so that it never competes with the head reads.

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
pair is charged as one TLP with two headers and the sum of the data credits.
A local TLP is tested against and charged to the VC that the TC field of its
own header maps to in ``i_cfg.tc_vc``, so a UR completion goes on the VC of
its request's TC.

The scheduler keeps, per VC and class, the limit less the consumed count in a
register, formed a cycle ahead from the arriving limits, so the credit test of
a head is made from registers only. A pick does not add its charge at once. It
loads the charge into a register, which is added to the consumed count and
taken off the balance in the next cycle, and the test of the next pick adds
the held charge to its own need. Three counts take a pick's pops one cycle
late: the stale count of each queue, which subtracts them at the start of the
next cycle so that the discard rule stays exact, the TLP count behind
``o_room``, and the count of posted TLPs that have left per VC. The last two
can only hold room back, or hold an NP or CPL TLP back, for one more cycle.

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
without taking credits and without counting as a drop. A Deassert for a pin
that the port never asserted or already deasserted, or for an upstream pin
that another port still holds, is therefore dropped, and the Deassert that
leaves the upstream pin with no holder is sent. The four Deassert_INTx that
``ins_rx`` queues when a downstream link goes down are handled the same way.
The wires are cleared only by the core reset. A message discarded after a
link fall does not change them. On every other port INTx messages leave
unchanged.

PME_TO_Ack on the upstream port
-------------------------------

On the upstream port, every PME_TO_Ack in a posted queue is dropped when it is
picked, without taking credits and without counting as a drop, and its source
port is marked as having answered. The downstream set is every port other than
``i_cfg.upstream_port``, so inter-switch ports take part.

A round opens on ``i_pme_turn_off``, which the upstream port's ``ins_rx``
raises for one cycle when it presents the descriptor of a PME_Turn_Off
broadcast. The unit registers the pulse and ``i_pme_turn_off_mask``, and in
the next cycle the ports of the mask that are downstream and whose bit of
``i_ports_up`` is set become the members. The copies of the broadcast pass
through the ingress buffer, a plane, the reorder buffer and a downstream
output queue before a link partner can answer, so the round is open long
before its first answer arrives. Membership needs only the mask, not the
copies. On every port that is not upstream the pulse is ignored.

A member whose link goes down leaves the round for good. A port whose link
comes up after the PME_Turn_Off is not a member, so its answer is ignored and
the round does not wait for it. An answer taken while no round is open is
ignored too. A round ends when every remaining member has answered. The unit
then loads one PME_TO_Ack into its local posted slot, with ``i_bridge_id`` as
requester ID, sends it at the next TLP boundary on the VC of TC 0 and clears
the marks. If the member that falls was the last one that had not answered,
its link fall ends the round. A round whose members have all gone down ends
without a message, and a pulse whose mask holds no member opens no round.

A pulse while a round is open adds the ports of its mask to the members and
keeps the marks, so one PME_TO_Ack answers both broadcasts. A pulse in the
cycle in which a round ends joins that round in the same way. A fall of the
upstream link clears the marks, the members and a pending acknowledgement.
The message fields are given in the interface specification, section
PME_TO_Ack. On every other port PME_TO_Ack messages leave unchanged.

Output stage
------------

A pick enters a holding register, where its cell lists are read in its first
cycle: the head's place in the bank of its parity and, for a pair, the next
place in the other bank. The pick frees its descriptor places at once. A later
TLP of the queue can take a freed place only after its first cell is taken in
the cycle after the pick at the earliest (``a_tlps_kept`` counts TLPs from the
first cell), so its list is written two cycles after the read. The answer
holds until the next pick's read, which is made only after this pick has
moved on.
The pick moves on to fetch when the previous one has fetched its last cells,
and takes its lists from the RAM in its first fetch cycle and from registers
after it. A local TLP carries its cell and needs no list. It goes from the
holding register straight into the window, behind the last cells of the pick
before it, in a cycle in which the window holds at most seven cells.

The output stage holds a window of 12 cell places in leaving order. Each
cycle it takes up to four cells of the current pick. Reader l of the cell
store serves banks 2l and 2l+1. In each cycle it chooses the oldest cell in
the window that still needs a read from those banks, or, when there is none,
a cell of those banks that is being fetched into the window in that cycle. It
presents the request to the store in the next cycle, so two readers never
meet on a bank and the window search is timed apart from the store. A read
that loses its bank to a waiting write is chosen again. A cell is freed in the
store when its data returns.

Beats are formed from the oldest cells. A segment carries up to two cells of
one TLP, and a TLP starts only at a segment. A beat is sent when its first
segment is complete and, if that TLP continues, its second segment carries the
continuation. Otherwise the second segment carries the start of the next TLP
when its cells are ready, or nothing. A TLP that starts in segment 1 continues
in segment 0 of the next beat. ``o_tx_eop_dw`` is (dwords - 1) mod 16 of the
ending TLP. The beat sits in an output register and is held until
``i_tx_ready`` is high. ``o_tx_valid`` is low while ``i_link_up`` is low,
from the first cycle of a fall, because it is gated by the pin itself. A beat
held in that cycle is not taken, and is discarded in the next cycle with the
rest of the port's TLPs.

Link down
---------

When ``i_link_up`` falls, every TLP then in the skid, in a queue, in the
output stage or in the output register is discarded, and so is every TLP
whose last cell is taken while the link is down. Cells are still taken and
room is still reported, so the reorder buffer keeps draining. A TLP that had
already started on the link is cut there. Every discarded non-posted request
is queued for ``o_ur`` with its source port and its 4-dword header, so that
``ins_cfg`` completes it with UR. When the two-entry UR queue is full,
discarding stops until it drains. Local TLPs offered while the link is down
are accepted and dropped. Every discarded TLP counts as one drop in
``o_stat``, except INTx messages dropped by collapse.

TLPs that arrive after the link comes back up are sent with the new credits,
even while older TLPs are still being discarded.

Depth and statistics
--------------------

``o_depth[vc]`` is the number of cells that the VC's three queues hold,
skid included. ``o_stat`` is registered and counts the previous cycle:
``tlps`` is the number of TLP starts in the beat accepted, ``dwords`` the
dwords it carried, and ``drops`` the discarded TLPs. Drops beyond three in a
cycle are carried into later cycles.

Ports
-----

======================= ===== ===================================================
Port                    Dir   Description
======================= ===== ===================================================
``i_port_id``           in    This port's number
``i_cfg``               in    Upstream port, TC-to-VC map and VC weights are read
``i_cell[4]``           in    Cells from the reorder buffer
``o_cell_ready``        out   All valid cells on ``i_cell`` are taken this cycle
``o_room[vc][cls]``     out   Cells each queue can still take
``i_local_cfg``         in    One-cell TLP from ``ins_cfg``, valid/ready
``i_local_cong``        in    One-cell TLP from ``ins_cong``, valid/ready
``o_tx_*``              out   Beat to the controller, valid/ready with
                              ``i_tx_ready``
``i_link_up``           in    Data link layer up
``i_ports_up``          in    DL_Up of every port, bit p for port p. Read only
                              on the upstream port, for PME_TO_Ack gathering
``i_bridge_id``         in    Requester ID of this port's own bridge, used for
                              the switch's PME_TO_Ack on the upstream port
``i_pme_turn_off``      in    One-cycle pulse from the upstream port's ``ins_rx``
                              for each PME_Turn_Off broadcast. Read only on
                              the upstream port, registered
``i_pme_turn_off_mask`` in    Ports that the broadcast is sent to, bit p for
                              port p, valid with ``i_pme_turn_off``, registered
``i_fc_*_limit[vc]``    in    Partner's credit limits, 8-bit header, 12-bit data
``i_fc_*_inf``          in    Infinite credits per VC and type
``o_ur``                out   Discarded NP request for UR, valid/ready with
                              ``i_ur_ready``. The data carries the request's
                              4-dword header in bits 127:0 and zeros above
``o_depth[vc]``         out   Cells held per VC
``o_stat``              out   TLPs, dwords and drops of the previous cycle
======================= ===== ===================================================

Timing
------

A cell taken in cycle t is offered to the store in t+1, leaves the skid in the
cycle it is written and reaches its queue two cycles later. The pick, the cell
list read, the fetch with the read choice, the read request and the read take a
cycle each, and cells returning from the store are packed in the cycle they
arrive, so the output register adds one. The settings are registered, so a
change of ``i_cfg`` takes effect one cycle later. ``o_tx_valid`` also follows
``i_link_up`` through a gate in the same cycle.

Assertions
----------

==================== ============================================================
Label                Property
==================== ============================================================
a_skid_no_overflow   The write skid never holds more than eight cells
a_offer_register     The registered offers are the held entries not yet written
a_head_one_hot       The one-hot head matches the skid's head
a_written_in_window  Only held entries among the four oldest are marked written
a_retire_written     Only skid entries that are held leave it
a_taken_offered      The store takes only offered writes
a_queue_contiguous   A queue's cells come one TLP after another
a_cell_ready_offer   Cell ready is high while the skid has room for four
a_cap_kept           No queue holds more cells than its cap
a_tlps_kept          No queue has more TLPs than descriptors
a_total_in_queue     All queues together hold at most 512 cells
a_pair_from_queue    A pair is only picked from a queue
a_charge_of_pick     A queue pick charges its own VC and class
a_pop_head           Only a marked or discarded head leaves a queue
a_ur_stable          ``o_ur`` holds its entry until taken
a_local_cfg_stable   A local TLP is held until taken
a_window_no_overflow The read window never takes more than 12 cells
a_pop_fetched        Only read cells are packed
a_ur_no_overflow     The UR queue is never pushed when full
a_tx_hold            A beat not taken stays on ``o_tx_data``
a_data_after_grant   Read data only follows a granted read
a_list_bank_room     No more cell lists reach a bank than it writes and parks
a_list_bank_parity   The bank given at arrival is the parity of the list's place
a_list_of_job        A pick fetches with the cell lists last read for it
a_list_read_kept     A picked place is not written again in the cycle of its read
a_desc_no_overflow   A queue's descriptor list never overflows
a_met_in_queue       Marked descriptors are queued descriptors
a_walk_position      The walk position is the head plus the marked count
a_stale_in_queue     Descriptors marked for discard are queued
a_round_on_turn_off  A PME_TO_Ack round opens only on ``i_pme_turn_off``
==================== ============================================================

Verification
------------

The unit test is in ``dv/units/tx``. Its harness ``tb_tx`` flattens the ports.
A Python model stands in for the reorder buffer: it releases each TLP only
after the posted TLPs of its VC pushed before it, and only into the room
reported. While ``o_cell_ready`` is low it offers a one-cell TLP that is not
in the model, so a cell taken then would leave as an unknown TLP. The harness
can hold any new write back from the store for a cycle, as a busy bank would,
by forcing the store's write valid low from the testbench; a write the store
has already seen stays offered.

The checker rebuilds every TLP from the beats and checks that it is
unaltered, leaves once, keeps its queue order, leaves after the posted TLPs
that were released before it (unless it is a completion with RO), and never
overruns a credit limit. INTx messages are checked against a model of the
wires and the collapse in queue order. It checks that no beat is offered in a
cycle in which ``i_link_up`` is low. After a link fall it checks that every
TLP not sent was discarded, that the UR entries are exactly the discarded
requests, and that the drop count matches.

===================================== ============================================================
Test                                  What it covers
===================================== ============================================================
``mixed_traffic``                     Random classes, VCs and sizes, slow credits, 40%
                                      backpressure, a reset in mid-traffic and traffic in the
                                      first cycle after it
``packing_two_per_beat``              One-cell TLPs behind backpressure, two starts to a beat
``credit_throttle_per_type``          Without NP header credits only reads stop. A posted data
                                      limit lets exactly five 16-dword writes through
``infinite_credits``                  Zero limits with infinite flags, then one finite type
``write_burst_then_read``             Sixteen 256-byte writes, a read and a completion, with
                                      posted credits returned one at a time
``np_starved_posted_flood``           NP credits at zero while 4,200 posted TLPs pass, then every
                                      read leaves
``ro_completion_passes``              A completion with RO passes writes stuck on credits, one
                                      without RO does not
``intx_collapse_upstream``            Two ports on one upstream pin, one behind a write burst, and
                                      300 random messages and writes
``intx_passes_downstream``            INTx messages leave unchanged on another port
``local_priority``                    Local TLPs pass a queued backlog, and wait for credits
``vc_weights``                        Weights 3 and 1 give VC0 75% of the TLPs
``link_down_and_up``                  A fall with full queues, arrivals and a local TLP while
                                      down, UR backpressure, a rise with new credits, and a one-
                                      cycle flap
``throughput``                        Rates below
``bank_waits_keep_release_order``     9-cell posted writes and 1-cell completions of one domain,
                                      with 40% of new writes held back per lane and bursts of 2 to
                                      7 cycles with every lane held, so that ``o_cell_ready`` goes
                                      low often
``bank_waits_mixed_traffic``          Random traffic on both VCs with writes held back, slow
                                      credits and backpressure
``intx_deassert_without_change``      On the upstream port, ports 3 and 7 (pin A) and port 2 (pin
                                      B) share INTD. Deasserts for a pin never asserted, already
                                      deasserted, or for a wire another port holds are dropped.
                                      Exactly Assert_INTD and then Deassert_INTD leave, and no
                                      drop is counted
``intx_link_down_deasserts``          Port 6 holds pins A and C, port 2 pin A. Port 6 sends ten
                                      writes under throttled posted credits, then a Deassert for
                                      each of its four pins, as ``ins_rx`` queues them at a link
                                      fall. Only Deassert_INTA leaves, after every write, and port
                                      2's later Deassert lowers INTC
``pme_to_ack_gathered``               A PME_Turn_Off to downstream ports 1, 2 and 5, each sending
                                      writes, a PM_PME and its PME_TO_Ack under throttled posted
                                      credits. Exactly one PME_TO_Ack leaves, last, with the
                                      upstream bridge's ID. In a second round port 5 does not
                                      answer, and exactly one more leaves when its link goes down.
                                      No drop is counted
``pme_to_ack_link_up_during_round``   A PME_Turn_Off to ports 1 and 2, then the links of ports 6
                                      and 9 come up before any answer. Answers of ports 9 and 1
                                      end nothing, and port 2's answer ends the round with exactly
                                      one PME_TO_Ack. In the next round port 9's link falls and
                                      comes back before it answers, and port 2's answer ends it
``pme_turn_off_joins_open_round``     An answer with no round open sends nothing. After a
                                      PME_Turn_Off to ports 1 and 2 and port 1's answer, a second
                                      one to ports 1, 2 and 3 joins the round. Exactly one
                                      PME_TO_Ack leaves after ports 2 and 3 answer, and later
                                      second answers of ports 1 and 2 send nothing
``pme_to_ack_passes_downstream``      PME_TO_Ack messages leave unchanged on a port that is not
                                      upstream
``local_beside_dropped_message``      Local TLPs offered while the VC0 posted head is a no-op
                                      Deassert or a forwarded PME_TO_Ack, which are dropped
                                      silently. Every local TLP leaves once and no drop is
                                      counted
``flight_refill_after_room_seen``     The reorder buffer model refills flight places freed in
                                      the cycle it uses a room, while the host stops and starts.
                                      A posted queue holds more than 16 TLPs and no list
                                      overflows
``cell_lists_meet_on_a_bank``         One-cell TLPs of four queues, up to four a cycle, with 30% of
                                      store writes held back. Lists meet on a bank, are parked
                                      and read in the cycle after they land, and last cells wait
                                      in the skid for a bank. Every TLP leaves unaltered and in
                                      order
``cell_lists_near_full``              Posted header credits at zero fill the VC0 posted queue
                                      past 16 TLPs with store writes held back, then credits
                                      return one every two cycles, so every list place is
                                      popped and written again while the queue stays nearly full
``beat_held_at_link_fall``            A beat with two reads is held by ``i_tx_ready`` low, then
                                      the link falls in a cycle with ``i_tx_ready`` high. The beat
                                      is not offered, both reads are counted as drops and not as
                                      sent, and both are returned on ``o_ur``
``local_tlps_on_own_vc``              With TC 4 to 7 on VC1, local TLPs of TC 0 and 3 leave on VC0.
                                      A completion of TC 5 and a message of TC 6 wait while VC1
                                      has no header credits of their types and VC0 writes leave.
                                      One VC1 credit of each type then passes exactly one of the
                                      local and queued TLPs that want it, and one more VC0
                                      completion credit passes a VC0 completion
===================================== ============================================================

Rates measured by ``throughput`` with ``make build/test/tx/sim/test_tx.ok``,
open credits and no backpressure:

============================ ================== =========================
Traffic                      Measured           Needed
============================ ================== =========================
256-byte writes              0.300 TLPs a cycle 0.281 (line rate)
One-cell reads, both VCs     2.0 TLPs a cycle   2 TLPs a cycle
============================ ================== =========================

Limitations
-----------

* The first beat leaves more cycles after the first cell arrives than the
  four cycles the latency budget gives this unit.
* Only two TLPs of the same queue go in one cycle. Two one-cell TLPs of
  different queues take two cycles.
* The VC weights count TLPs, not bytes.
* The virtual INTx wires are kept across link falls of the upstream port.
* The unit holds 14,453 flop bits against its share of 10,000 and meets
  2.5 ns with 179.3 ps to spare, on the path from the credit balances through
  the pick to a queue's descriptor count (``make synth-unit UNIT=ins_tx``). The rest is held by pipelines and
  by tables below the macro size: the descriptor lists of the six queues
  with their read and bypass registers and counters
  (3,540), the output window (3,072 bits of cells and 372 of place fields),
  the write skid (2,048 bits of cells and about 450 of fields), the output
  register (1,024), the local holding registers and the pick stage's local
  cell (782), the open cell list stages and the parked lists (630), the
  store's free map and bank state (816) and the UR queue (268).
* The window has 12 cell places, which gives 0.300 TLPs a cycle of 256-byte
  writes against the 0.281 of line rate, a margin of 7%.
* Last cells of different queues can meet on a cell list bank. A bank takes
  two lists in one cycle at most, one written and one parked, so small TLPs of
  several queues can wait in the skid. In ``cell_lists_meet_on_a_bank``, with
  30% of store writes held back as well, 1,200 TLPs take 914 cycles.
* The caps are fixed at design time, so a VC that carries no traffic keeps
  its cells unused.
* The descriptor lists and tag copies are below the size at which the RAM
  wrapper uses a macro, so they are built from flops.
