Crossbar plane (ins_plane)
==========================

A plane is a ``NUM_PORTS`` x ``NUM_PORTS`` crossbar for 256-bit cells. The
switch has ``NUM_PLANES`` of them. Each input is an ingress buffer, each output
an egress reorder buffer. The plane connects one input to one output for the
whole of one TLP, so the cells of a TLP leave an output contiguous and in order,
and a TLP never changes plane. A new connection is matched while the current
TLP of an input or output is still in its last cells, so TLPs follow each other
without idle cycles.

Ports
-----

=================== ===== ========================================================
Port                Dir   Meaning
=================== ===== ========================================================
``i_enable``        in    Low: no new grant. TLPs already granted finish.
``i_req[i][e]``     in    Ready FIFO (plane, ``e``) of ingress ``i`` is not empty.
``i_req_cells``     in    Cells of the head TLP of that FIFO (1 to 9).
``o_grant[i]``      out   Input ``i`` is granted the head TLP of FIFO ``o_grant_dst[i]``.
``o_grant_dst[i]``  out   Output of the grant.
``i_cell[i]``       in    Cells of the granted TLPs of input ``i``, ``valid`` low for a gap.
``o_cell_ready[i]`` out   Input ``i`` is connected and its output holds a credit. A valid cell is taken in every cycle with ready high.
``o_cell[e]``       out   Cells for egress ``e``, ``valid`` low for a gap.
``i_out_credit[e]`` in    One credit returned for output ``e``: a cell left the skid FIFO behind it.
``o_waiting[e]``    out   Inputs that want output ``e`` and are not connected to it.
``o_idle``          out   In the cycle before: no connection, no granted or matched TLP, no cell inside.
=================== ===== ========================================================

The request ports follow the ingress buffer's rule: ``i_req`` and
``i_req_cells`` in cycle t show every push up to t-1 and every grant up to and
including t-1. In reset the plane grants nothing and ``o_cell_ready`` is low.

Granted TLPs
------------

Every input keeps a queue of at most ``GRANTS`` granted TLPs that have not yet
delivered their last cell, and every output a queue of at most ``GRANTS`` TLPs
assigned to it. ``GRANTS`` is a parameter of the plane that defaults to the
package's ``PLANE_GRANTS`` (2), the number of granted TLPs that an ingress
reader can hold. An input queue is in grant order, because the ingress
reader streams its TLPs in that order. Input ``i`` is connected to output ``e``
when the oldest TLP of ``i`` goes to ``e`` and is also the head TLP of ``e``.
Only then is ``o_cell_ready[i]`` high. The TLP leaves both queues with the cell
that has ``last`` set, and the next TLP of either port can be connected in the
following cycle.

An output queue is in grant order too, except for one swap. When an output
holds two TLPs or more, its head is not connected, the input of the second TLP is
waiting for this output and the input of the head is not, the two change
places and the second TLP is connected in the next cycle. A head that is not
connected has sent no cell, so a swap never splits a TLP, and two TLPs of one
input never change places. No swap is made while a claim is held (see the wait
bound below).

A grant appends its TLP to the queue of its input and of its output in the
same cycle, and a cycle has at most one grant per input and per output. The
plane cannot deadlock. The oldest unfinished TLP heads its input queue. At its
output it is either the head, and so connected, or it waits behind a TLP that a
swap moved ahead. That TLP heads its own input, because it was swapped only
while its input waited for this output, so it is connected.

A port is eligible for a new TLP when its queue holds fewer than ``GRANTS``
TLPs and is either empty or holds at most ``LOOKAHEAD`` (5) cells: the cells
left of its head and every cell of the TLPs behind it. The queue includes the
decision being issued in the same cycle, as one cell, and leaves out any TLP
that finishes in it. A decision larger than ``LOOKAHEAD`` is refused unless
the port is otherwise empty. With two grants this is the rule that a port takes
its next TLP when it is empty or holds one TLP with at most five cells left. A
decision counts even when it is dropped at issue (below), which costs the port
at most one cycle of eligibility.

Eligibility is computed twice. The early value is held in a flop per input
and per output, set in the cycle before from the next queue state and the
decision being registered, so that the matcher starts from flops. It expects
the last cell of a connection to be taken when it is due, on the input side
whatever the output's credits, and it takes the size of the decision being
issued from the request sizes of the cycle before. That size differs only when
the same pair was also granted in the cycle before. The exact value uses the
cells and request sizes of the cycle, and it is applied only to the final pairs
of a decision, so that the request cells and sizes never pass through a
matching round. A wrong early guess drops a match, never grants a wrong one.
The room of each queue, with and without a decision and with and without a
finish, is also kept in flops, set from the next queue state, so that neither
value adds up cell counts in its cycle.

Matcher
-------

The matcher is an iterative round-robin matcher with two iterations, one per
pipeline stage, and a grant register behind them.

#. Stage 1 takes the candidate pairs: requested, both ports eligible by the
   early value, allowed by the claims (see Starvation bound). Every output
   grants one requesting input from its grant pointer, and every input accepts
   one grant from its accept pointer. The first-iteration pairs and the
   candidates are registered.
#. Stage 2 keeps the stage-1 pairs that the claims of the cycle still allow,
   except a pair that is being granted in this cycle, and runs a second grant
   and accept round over the ports that no kept pair uses. Its candidates are
   the registered ones of stage 1 and those of the cycle. A pair being granted
   in the cycle is offered again only among the candidates of the cycle, and
   only if its input requested no other output in the cycle before, because
   its FIFO may be empty. Each resulting pair is kept only if both its ports
   are eligible by the exact value, and the result is registered.
#. The registered pairs are issued on ``o_grant`` in the next cycle, each if
   its request is still set and the claims of the cycle allow it.

The grant pointer of an output moves to one past the input that accepted it in
the first iteration, and the accept pointer of that input to one past the
output. The move is made at the start of the next cycle from the registered
pairs, and both iterations of that cycle already use the moved pointers. The
pointers are held as masks of the positions after the last pick. The mask
above every first-iteration grant is registered with the pairs, and an output
whose grant was accepted takes that mask as its pointer.

A request is granted in the second cycle after it is seen at the earliest,
through the second iteration. ``i_req`` shows a grant only a cycle later, so in
the first iteration a pair that is being granted stays a candidate only if its
input has no other candidate. A decision whose request has gone in
the issue cycle is dropped, which happens when the grant of the cycle before
emptied the FIFO. One pair can thus be granted in consecutive cycles while its
FIFO holds more TLPs, and an input can start a new TLP every cycle while the
reader presents each first cell within ``GRANTS - 1`` cycles of its grant
(see the verification figures).

Cells pass through an input register and an output register, so a cell taken
in cycle t appears on ``o_cell`` in cycle t+2. The latency is fixed.

Toward the ingress buffers, ``o_grant_dst`` and ``o_cell_ready`` come straight
from flops. The ready flop is set from the next connection and credit state,
so it equals the sending test of its cycle. ``o_grant`` is the registered
decision gated by the request and claim of its pair in the issue cycle, an
AND-OR of flops. The plane takes the ``last`` flag of a cell from its own count
of the TLP's cells, and only the cell's ``valid`` bit reaches the connection
state in the cycle it arrives. Registering that bit too would delay every
finish by a cycle, and with two reader contexts an input could then start a
one-cell TLP only in two cycles of three.

Output credits
--------------

Every output has a credit counter that starts at ``PLANE_CREDITS`` (5) after
reset, one credit per entry of the skid FIFO in the reorder buffer behind it.
A cell taken for the output spends a credit, and ``i_out_credit[e]`` returns
one when the reorder buffer's cell buffer takes a cell of that output, from the
FIFO or straight from ``o_cell`` while the FIFO is empty. The counter is registered, so a credit
returned in cycle t can be spent in cycle t+1.

``o_cell_ready[i]`` is high only while input ``i`` is connected and the
counter of its output is not zero. A connection whose output runs out of
credits is paused: the input keeps its cells in the ingress buffer, and the
cells already taken still leave the plane two cycles later. The connection
stays in both queues until the cell with ``last`` set has been taken, so a
pair matched ahead takes over the input or the output only after that cell,
and two TLPs never interleave on one output. The plane itself never holds a
cell back.

The round trip of one credit is four cycles when the reorder buffer takes a
cell in the cycle it arrives: the cell is taken in cycle t, is on
``o_cell`` in t+2, the credit returns in t+3 and is spent again in t+4.
Eight credits therefore cover the round trip of the skid FIFO's own register
stages as well, and a connection that is never short of credits runs at one
cell per cycle.

Starvation bound
----------------

Plain round-robin can starve a request whose input and output are never free
together. An example is two streams, 0 to 1 and 4 to 5, that saturate the plane
with 9-cell TLPs while input 4 also holds a TLP for output 1. Input 4 and
output 1 then become eligible at different times, forever.

Every pair (input, output) therefore has an age counter. It counts the cycles
in which the request is present and not granted, and clears on a grant or when
the request goes. A request whose age reaches ``AGE_LIMIT`` (63) is *aged*.

Aged pairs are served in frames. When no pair is a member of the current frame,
every aged pair joins the next one in a single cycle. A member leaves when it is
granted or its request goes, and a pair that ages while a frame is open waits
for the next frame. Members take *claims* one at a time: a picker chooses a
member whose input and output are both unclaimed, round-robin over inputs and
then over that input's members, and the claim is taken two cycles later if the
pair is still a member. A pick takes three cycles, and a new pick starts in
every cycle in which none is in flight and a member is free. Claims thus form a
matching, and several are held at once.

While a claim is held, the claimed input is a candidate for the claimed output
only, and the claimed output for the claimed input only. A decision that a
claim taken since then forbids is dropped at issue. Both ports finish the TLPs
they already hold and are granted to each other as soon as both are eligible.
The claim ends at that grant.

The bound uses these terms:

============ ==================================================================
Term         Meaning
============ ==================================================================
``N``        Number of ports
``L``        Largest TLP in cells (9)
``A``        ``AGE_LIMIT`` (63)
``R``        Longest interval between two cells of a connection that is not
             waiting for its last cell, set by output credits and reader gaps
``G``        ``GRANTS``, granted TLPs per input (2)
``D``        Longest time a claim is held, ``G × N × L × R + 3``
``F``        Longest frame, ``(2 × N − 1) × D + 3 × N × N``
``W``        Longest wait at the head of a ready FIFO, ``A + 2 × F + 2``
============ ==================================================================

A claim first held in cycle c is granted by c + D. At most G TLPs per input
are granted and unfinished at c, so at most GN in the plane. No output swaps
from c on, and a TLP that a swap moved ahead earlier was granted before c. So
the oldest of these TLPs that has not finished is either connected, or waits
behind one of them that is connected, and one of them delivers a cell at least
every R cycles. Every TLP granted before c has therefore finished by c + GNLR. The claimed ports take no other
TLP meanwhile, so they are then empty and eligible, the claimed pair is the only
candidate of both, and its grant is issued within three more cycles.

A frame that starts in cycle s has at most N × N members and ends by s + F. A
member P = (i, e) that is not yet claimed is, in each cycle, either blocked,
because another member holds a claim on i or e, or free. At most 2(N − 1) other
members share a port with P, each claims at most once per frame, and each claim
is held at most D cycles. While P is free, the picker is busy with a pick of its
own, which takes three cycles per member. P is therefore claimed by
s + 2(N − 1)D + 3N², and granted D cycles later.

A request that reaches the head of its ready FIFO in cycle h is aged by h + A,
waits at most F for the open frame to end, joins the next frame in the cycle
after, and is granted within F of its start. Every TLP at the head of its ready
FIFO is therefore granted within W cycles:

The figures below are for two grants per input.

============ =========== =========== =========== ============
Ports        D (R = 1)   F (R = 1)   W (R = 1)   W (R = 3)
============ =========== =========== =========== ============
4            75          573         1,211       3,227
16           291         9,789       19,643      55,355
============ =========== =========== =========== ============

A TLP with k TLPs ahead of it in its ready FIFO is granted within (k + 1) × W
cycles, because the age of a pair starts again at each grant.

When the aged request is the only one, as in the example, it is granted within
``63 + 2 * 9 * R + 8`` cycles of reaching the head of its FIFO, which is 89
cycles for ``R`` = 1 and 125 for ``R`` = 3. The testbench checks both figures.

Status
------

``o_waiting[e]`` counts the inputs that request output ``e`` or hold a granted
TLP for it, and are not connected to it. It is registered twice and so lags the
requests by two cycles. ``ins_cong`` compares it with the flag threshold.

``o_idle`` is high when, in the cycle before, no input held a granted TLP, no
match or grant was in the matcher pipeline, no grant was issued and no cell was
in the cell registers. It is registered, so it lags by a cycle. New work in a
plane starts only from a request, which the balancer sees as a ready list that
is not empty in the same cycle, so the lag never hides work from the drain
check. The balancer disables a plane only after ``o_idle`` and the other drain
conditions have held for four cycles.

With ``i_enable`` low the matcher issues nothing and holds its pointers. TLPs
already granted finish, and the plane becomes idle.

Constants
---------

==================== ====== =================================================
Name                 Value  Meaning
==================== ====== =================================================
``GRANTS``           2      Granted TLPs per port not yet finished, from ``PLANE_GRANTS``
``LOOKAHEAD``        5      Cells left when a port takes its next TLP
``AGE_LIMIT``        63     Cycles a request waits before it is aged
``PLANE_CREDITS``    5      Credits per output after reset
Grant latency        2      Cycles from a visible request to the earliest grant
Cell latency         2      Cycles from a taken input cell to ``o_cell``
==================== ====== =================================================

Verification
------------

The testbench in ``dv/units/plane`` drives the plane with a model of the
ingress buffers: ready FIFOs per output, the request timing above, a read delay
of two cycles from grant to first cell unless a test says otherwise, and
random gaps. Behind every output it models the skid FIFO, which passes a
cell on with a chance per cycle set by the test (every cycle unless a test
says otherwise) and returns its credit. The scoreboard keeps its own credit
count per output, fails a ready without a credit or a skid FIFO past eight
cells, expects every taken cell on its output exactly two
cycles later, checks that each output carries one TLP at a time in order per
input, that grants follow the request and queue limits, that nothing is granted
while the enable is low, and that ``o_idle`` is low while anything is in
flight. Every test drains the plane and checks that every TLP was delivered.
The tests run with 16 ports and two grants per input under ``make test``. You
can run them at 4 ports on Verilator with ``NUM_PORTS=4`` in the environment
and ``-GNUM_PORTS=4`` as an extra argument of ``tools/cocotb_sim.sh``, and
with four grants per input by adding ``PLANE_GRANTS=4`` and ``-GGRANTS=4``.
Both passed at 4 ports on Verilator. ``make test`` runs neither.

========================== =========================================================================
Test                       What it checks
========================== =========================================================================
``uniform_random``         Uniform traffic of 1 to 9 cells at moderate load, 10% gaps
``uniform_saturated``      Every input saturated with 9-cell TLPs to uniform outputs
``adversarial``            A hot spot, two hot outputs with 1- and 9-cell TLPs, rotating permutations
``review_starvation_case`` The example above at nine phase offsets, against the 89-cycle bound
``fairness``               Sixteen inputs on one output get even shares
``back_to_back``           A permutation of 9-cell streams, and two inputs crossing over two outputs
``one_cell_tlps``          One-cell TLPs: alternating outputs, one output per input, one TLP per
                           queue (decisions dropped at issue), read delay 2
``ready_gaps``             Half of all cell cycles are gaps
``enable_low``             Enable low under load: no grants, drain, idle, then resume
``reset_mid_traffic``      Three resets under load with requests in the first cycle after reset
``credit_pause``           Credits returned at random on every output (chance 0.1 to 1 per cycle) under
                           back-to-back 1- and 9-cell TLPs, then half the outputs without credits
                           for 400 cycles, then one-cell TLPs
``credit_starvation_case`` The example above with output 1 returning a credit every third cycle,
                           against the 125-cycle bound
``saturated_throughput``   Sixteen inputs with 9-cell TLPs to random outputs, 2, 4 and 8 TLPs queued
                           per input, credits returned with a chance of 0.85 to 1 per output;
                           prints cells a cycle on the plane and the share of ports idle while a
                           request waits for them
``small_tlp_throughput``   Sixteen inputs with 1- and 3-cell TLPs to random outputs, 4 queued per
                           input, random credits; prints grants and cells a cycle and the number of
                           swaps, and compares with the 5.3 grants a cycle of the 64-byte read run
``one_pair_rate``          One input sends back-to-back one-cell TLPs to one output: a grant every
                           cycle with the first cell a cycle after the grant, then the rate at read
                           delays of 2 and 3 against ``GRANTS`` TLPs per delay plus one cycles
``one_pair_reader_delay``  The same pair with the ingress reader's delay of a one-cell stream (3
                           cycles) against one TLP a cycle. Expected to fail with two grants per
                           input
========================== =========================================================================

Figures measured by ``make test`` on the simulator and on Verilator (seed 1):

=============================================== ===================================
Case                                            Result
=============================================== ===================================
Permutation of 9-cell streams                   1.00 cells per cycle on every output
Two inputs crossing over two outputs            1.00 cells per cycle on both outputs
Uniform outputs, every input saturated, 9 cells 0.90 cells per cycle per output
Saturated, 2 TLPs queued per input, 9 cells     10.62 cells per cycle on the plane
Saturated, 4 TLPs queued per input, 9 cells     12.08 cells per cycle on the plane
Saturated, 8 TLPs queued per input, 9 cells     12.96 cells per cycle on the plane
1- and 3-cell TLPs, 4 queued per input          4.79 grants and 9.56 cells per cycle
Review case, worst wait                         74 cycles
Review case, credits every third cycle, worst   80 cycles
Sixteen inputs on one output, longest wait      117 cycles
One-cell TLPs, alternating outputs              1 grant per cycle per input
One-cell TLPs, one output per input             598 grants in 600 cycles per input
One-cell TLPs, read delay of two cycles         0.67 grants per cycle per input
One pair, one-cell TLPs, read delay 1           1.00 grants per cycle
One pair, read delay 2                          0.67 grants per cycle
One pair, read delay 2, 3 after a grant         0.60 grants per cycle
One pair, read delay 3                          0.50 grants per cycle
=============================================== ===================================

A TLP holds its place in the input queue from its grant until its last cell
is taken, and the plane sees that cell a cycle after it is taken. With a read
delay of d cycles, one input therefore reaches ``GRANTS / (d + 1)`` one-cell
TLPs a cycle on one plane, two in three cycles for d = 2. The ingress reader
presents the first cell three cycles after a grant whose metadata was not
fetched ahead, which at the top level is every grant of a one-cell stream, so
one stream of one-cell TLPs leaves at half a TLP a cycle there. Built with
``GRANTS`` = 4 (``-GGRANTS=4`` and ``PLANE_GRANTS=4`` in the environment), the
testbench passed at 4 ports, and one pair reached 1.00 grants a cycle at every
read delay up to three, but the ingress reader holds only two granted TLPs, so
the switch builds the plane with two. Synthesized alone at full size with
``GRANTS`` = 4 (the synthesis script of ``make synth-unit`` with ``GRANTS=4``
as a parameter), the plane holds 15,827 flop bits and misses 2.5 ns by 43.1 ps,
on the path from the sizes of the queued TLPs through the sums of the next
queue state into the early eligibility flops. A running count of each port's
queued cells would take the sums off that path.

The plane of the revision before the grant limit became a parameter gave the
same figures on Verilator. In the saturated runs, 19% to 34% of the inputs and
23% to 26% of the outputs are idle in a cycle while a request waits for them. A connection lasts a whole
TLP, so an input or output that finishes first waits for the other port of its
next pair. Neither a longer look-ahead (7 cells) nor a first iteration that
prefers pairs whose TLPs end together changed the figures by more than the
run-to-run spread.

Proofs
------

``make formal`` runs ``dv/formal/plane/plane.sby``, which has three tasks:

========= ============================================================================
Task      What it shows
========= ============================================================================
``claim`` Proved for all depths (PDR) at 4 ports with ``AGE_LIMIT`` 3 and free
          requests and grants: claims form a matching of frame members, members are
          aged, join only an empty frame and leave only when served, a claim keeps its
          output until its pair is served, the mask holds claimed ports for each
          other, and the picker starts whenever a member is free, finishes in two
          cycles and takes its claim
``hold``  Bounded to depth 24 at 2 ports: the whole plane with TLPs of 1 or 2 cells,
          a reader without gaps and credits returned at once. Every claim is granted
          within ``2 × N × 2 + 3`` cycles, grants respect the claims and the reader's
          queue matches the plane's
``hold4`` The same at 4 ports, bounded to depth 24
========= ============================================================================

The first claim can be taken about ten cycles after reset, so at depth 24 the
``hold`` task follows claims taken in cycles 10 to 13 over their whole bound of
11 cycles. The ``hold4`` task, whose bound is 19 cycles, follows no claim over
its whole bound. The frame and wait bounds above rest on these properties and on
the argument given with them, which is not itself checked by a tool.
