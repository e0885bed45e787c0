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
``o_idle``          out   No connection, no granted or matched TLP, no cell inside.
=================== ===== ========================================================

The request ports follow the ingress buffer's rule: ``i_req`` and
``i_req_cells`` in cycle t show every push up to t-1 and every grant up to and
including t-1. In reset the plane grants nothing and ``o_cell_ready`` is low.

Granted TLPs
------------

Every input keeps a queue of at most ``PLANE_GRANTS`` (2) granted TLPs that
have not yet delivered their last cell, and every output a queue of at most two
TLPs assigned to it. Both queues are in grant order. Input ``i`` is connected to
output ``e`` when the oldest TLP of ``i`` goes to ``e`` and is also the oldest
TLP of ``e``. Only then is ``o_cell_ready[i]`` high. The TLP leaves both queues
with the cell that has ``last`` set, and the next TLP of either port can be
connected in the following cycle.

A grant appends its TLP to the queue of its input and of its output in the
same cycle, and a cycle has at most one grant per input and per output. The
queues are therefore all ordered by grant time. A loop of ports each waiting on
the next would need some TLP to be granted before itself, so the plane cannot
deadlock.

A port is eligible for a new TLP when its queue is empty, or holds one TLP with
at most ``LOOKAHEAD`` (5) cells left. The count includes the decision being
issued in the same cycle and any TLP that finishes in it. A decision counts
even when it is dropped at issue (below), which costs the port at most one
cycle of eligibility and keeps the request, enable and reset inputs out of the
eligibility logic, because that logic feeds the matcher's second stage.

Matcher
-------

The matcher is an iterative round-robin matcher with two iterations, one per
pipeline stage, and a grant register behind them.

#. Stage 1 takes the candidate pairs: requested, both ports eligible, allowed by
   the claim (see Starvation bound). Every output grants one requesting input
   from its grant pointer, and every input accepts one grant from its accept
   pointer. The grant pointer of an output moves to one past the input that
   accepted it, and the accept pointer of that input to one past the output.
   Pointers move only on first-iteration accepts.
#. Stage 2 keeps the stage-1 pairs that are still candidates in this cycle, and
   runs a second grant and accept round over the ports that neither kept pair
   uses. The result is registered.
#. The registered pairs are issued on ``o_grant`` in the next cycle, each if
   its request is still set.

A new decision starts every cycle, so a request seen in cycle t is granted in
cycle t+2 at the earliest. ``i_req`` shows a grant only a cycle later, so a
pair that is being granted stays a candidate only if its input has no other
candidate. A decision is issued only if ``i_req`` of its pair is still set in
the issue cycle, and is dropped otherwise, which happens when the grant of the
cycle before emptied the FIFO. One pair can thus be granted in consecutive
cycles while its FIFO holds more TLPs, and an input can start a new TLP every
cycle.

Cells pass through an input register and an output register, so a cell taken
in cycle t appears on ``o_cell`` in cycle t+2. The latency is fixed.

Output credits
--------------

Every output has a credit counter that starts at ``PLANE_CREDITS`` (8) after
reset, one credit per entry of the skid FIFO in the reorder buffer behind it.
A cell taken for the output spends a credit, and ``i_out_credit[e]`` returns
one when a cell leaves that FIFO. The counter is registered, so a credit
returned in cycle t can be spent in cycle t+1.

``o_cell_ready[i]`` is high only while input ``i`` is connected and the
counter of its output is not zero. A connection whose output runs out of
credits is paused: the input keeps its cells in the ingress buffer, and the
cells already taken still leave the plane two cycles later. The connection
stays in both queues until the cell with ``last`` set has been taken, so a
pair matched ahead takes over the input or the output only after that cell,
and two TLPs never interleave on one output. The plane itself never holds a
cell back.

The round trip of one credit is four cycles when the skid FIFO passes a cell
on in the cycle after it arrives: the cell is taken in cycle t, is on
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
in which the request is present and not granted, and clears on a grant. A
request whose age reaches ``AGE_LIMIT`` (63) is *aged*. One aged pair per plane
at a time holds a *claim*, chosen round-robin over inputs and then round-robin
over that input's aged outputs. While the claim is held, the claimed input is a
candidate for the claimed output only, and the claimed output for the claimed
input only. Both ports finish the TLPs they already hold and are granted to each
other as soon as both are eligible. The claim ends at that grant.

With ``N`` = ``NUM_PORTS``, a claim is granted within ``D = 2 * N * 9 + 3``
cycles if the ingress buffers present the cells of granted TLPs without gaps:
no more than two TLPs per input are granted ahead of it, and they pass one after
another at worst. An aged request is claimed after at most ``N * N - 1`` other
claims. Every TLP at the head of its ready FIFO is therefore granted within
``63 + N * N * D`` cycles, which is 74,559 cycles at 16 ports and 1,263 at 4.
Every cycle in which an ingress buffer leaves a gap on a connection adds one
cycle to the claim that waits on it.

Paused connections stretch the bound but do not break it, because a paused
connection still holds its place in both queues and resumes as soon as its
output has a credit. If every output whose skid FIFO holds a cell returns a
credit at least once every ``R`` cycles, a connection delivers its cells at
one per ``R`` cycles at worst, and the claim is granted within
``D(R) = 2 * N * 9 * R + 3`` cycles. Every TLP at the head of its ready FIFO
is then granted within ``63 + N * N * D(R)`` cycles. ``R`` is the longest time
that a cell waits for a bank in the reorder buffer plus one cycle (see
Egress reorder buffer). With ``R`` = 1, which holds while no skid FIFO waits, the
bound is the one above.

When the aged request is the only one, as in the example, it is granted within
``63 + 2 * 9 * R + 8`` cycles of reaching the head of its FIFO, which is 89
cycles for ``R`` = 1 and 125 for ``R`` = 3. The testbench checks both figures.

Status
------

``o_waiting[e]`` counts the inputs that request output ``e`` or hold a granted
TLP for it, and are not connected to it. It is registered twice and so lags the
requests by two cycles. ``ins_cong`` compares it with the flag threshold.

``o_idle`` is high when no input holds a granted TLP, no match or grant is in
the matcher pipeline, no grant is issued in the cycle and no cell is in the
cell registers. The balancer disables a plane only after ``o_idle`` and the
other drain conditions have held for four cycles.

With ``i_enable`` low the matcher issues nothing and holds its pointers. TLPs
already granted finish, and the plane becomes idle.

Constants
---------

==================== ====== =================================================
Name                 Value  Meaning
==================== ====== =================================================
``PLANE_GRANTS``     2      Granted TLPs per input not yet finished
``LOOKAHEAD``        5      Cells left when a port takes its next TLP
``AGE_LIMIT``        63     Cycles a request waits before it is aged
``PLANE_CREDITS``    8      Credits per output after reset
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
The tests run with 16 ports under ``make test``. They also passed at 4 ports
on the simulator and on Verilator, run by hand with ``NUM_PORTS=4`` in the
environment and ``-GNUM_PORTS=4`` as an extra argument of
``tools/cocotb_sim.sh``. ``make test`` does not run that size.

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
========================== =========================================================================

Figures measured by ``make test`` on the simulator and on Verilator (seed 1):

=============================================== ===================================
Case                                            Result
=============================================== ===================================
Permutation of 9-cell streams                   1.00 cells per cycle on every output
Two inputs crossing over two outputs            1.00 cells per cycle on both outputs
Uniform outputs, every input saturated, 9 cells 0.91 cells per cycle per output
Review case, worst wait                         73 cycles
Review case, credits every third cycle, worst   91 cycles
Sixteen inputs on one output, longest wait      126 cycles
One-cell TLPs, alternating outputs              1 grant per cycle per input
One-cell TLPs, one output per input             598 grants in 600 cycles per input
One-cell TLPs, read delay of two cycles         0.67 grants per cycle per input
=============================================== ===================================

With a read delay of two cycles, two granted TLPs per input do not cover the
time from grant to first cell, so one-cell TLPs reach two in three cycles per
input on one plane.
