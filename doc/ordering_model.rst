Ordering model
==============

The reservation and release protocol between ``ins_seq`` and ``ins_reseq`` is
model-checked in Murphi (``dv/murphi/resv_msg.m``) at the smallest sizes at
which requests collide. The model is a message model. Every request, grant,
deny and retry is a message, and a message that the receiving state does not
expect stops the check with an error. You run it with ``dv/murphi/run.sh``.

What is modelled
----------------

One or two ingresses send to one egress on one VC. Each ingress keeps its live
TLPs in arrival order and numbers them per stream (P, NP, CPL) modulo a small
sequence space, so that numbers wrap after four or eight TLPs. The model
contains:

- enqueue with arrival barriers for NP and CPL, and ID barriers for posted TLPs
  with IDO set, over two requester classes;
- the ingress met pointer, the NP/CPL rule before reservation, and restamping
  of the barrier with the granted posted count at request;
- requests in sequence order with a limit per stream, answered in order;
- grants from the source floor or the shared pool under class caps, the
  claimant rule, the window deny, the deny state, retry and go-back;
- binding to an active plane, one FIFO per ingress and plane, arrival after
  any delay;
- release on the posted frontier with early release of RO and IDO TLPs,
  NP and CPL release in their own order after the barrier check;
- output class queues with room, the posted count of ``ins_tx`` ahead of each
  NP and CPL, and link credits of NP or CPL held at zero for a while or for
  ever;
- plane disable, drain and enable, with lookups that pick any active plane
  (so every plan change is covered).

It checks:

- the floor and shared counters equal the cells of the granted and unreleased
  TLPs at every step, and never exceed their pool or cap;
- grants come in sequence order per stream, retries name the denied TLP, and
  no grant arrives for a request dropped at a go-back;
- no bind goes into a disabled plane;
- on the link, a posted TLP never passes an earlier posted TLP unless it has
  RO set or IDO set with another requester, an NP never passes posted, a CPL
  never passes posted unless it has RO set, and NP and CPL stay in their own
  order;
- no state is stuck, so posted TLPs keep moving while NP and CPL credits are
  held at zero for ever;
- a stream head whose posted TLPs have all been released is seen as met by the
  egress (the property that found the hang below).

Sizes
-----

The state counts below were measured by ``make model``, in which the largest
size took about three minutes on a loaded machine. The bounded sizes run on one
thread, so that the breadth-first search explores every state up to the stated
number of steps, which covers about three TLPs end to end.

.. list-table::
   :header-rows: 1

   * - Size
     - Setting
     - Depth
     - States
   * - ``wrap_head_only``
     - One ingress, 1 posted and 2 NP live, window 2, numbers modulo 4,
       egress checks barriers at the head only
     - full
     - counterexample (expected)
   * - ``wrap``
     - The same with the checkpoint described below
     - full
     - 388,752
   * - ``pool``
     - Two ingresses, 1 posted each and 1 NP on ingress 0, 1- and 2-cell TLPs,
       floor 1, shared 2, caps 2 (P) and 1 (NP)
     - 24 steps
     - 286,507
   * - ``order``
     - One ingress, 3 posted live with RO and IDO, window 2, numbers modulo 8,
       two planes with disable and drain
     - 20 steps
     - 1,073,463

Left out
--------

The model has no cycles. The limit of two shared grants per egress per cycle
and one request per egress per cycle are not modelled, and the ingress met
pointer advances without delay. Deadlock is checked as a stuck state, so a
retry loop that never ends is not caught. A model of the reservation pipeline
cycle by cycle was not written. The commit-and-hold rule of the release
arbiter is not modelled, because starvation is not a safety property. CPL
streams and two VCs are in the model but in no size that was run, because the
state space grew past the time limit. The class-cap rule below follows from
reasoning and was not model-checked.

Findings
--------

**NP behind a blocked NP head hangs (changes the egress release rule).** In
``wrap_head_only`` the first NP of a stream waits at the head because its
output queue is full (NP credits held at zero). The second NP arrives with
barrier 1. Posted TLPs keep flowing and the frontier runs on to 3, which is
half the sequence space past the barrier. When the first NP leaves, the second
becomes the head and the modular compare reads "not met". If no more posted
TLPs come, it never leaves. At full size the same happens when the frontier
runs 2,048 past the barrier of a read waiting behind another read, which is
the corner case with NP credits held at zero and posted writes flooding the
egress. A check at the stream head alone is therefore not enough.

**Decision: the egress keeps a barrier checkpoint per (source, VC).** Because
the barriers of one stream never decrease and a barrier can only name posted
TLPs that were granted before the TLP was granted, ``ins_reseq`` must keep:

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``cp_posted``
     - 12
     - next posted sequence number to grant when the checkpoint was taken
   * - ``cp_seq[cls]``
     - 12 each, NP and CPL
     - next sequence number of the stream to grant when the checkpoint was
       taken
   * - ``met_upto[cls]``
     - 12 each, NP and CPL
     - every TLP of the stream below this number has met its barrier

In every cycle in which the frontier F has reached ``cp_posted`` (a half-range
compare, safe because ``cp_posted`` is at most 64 ahead of F), ``met_upto``
takes ``cp_seq`` (or the stream's next-to-release number if that is further),
and a new checkpoint is taken from the current grant counters. An NP or CPL
head is released when its barrier compare is met and latched as before, or
when its sequence number is below ``met_upto``. On release, ``met_upto`` moves
with the next-to-release number if it was equal to it. The cost is six 12-bit
registers per source and VC.

**The checkpoint must close when nothing is outstanding.** A first version of
the fix closed a checkpoint only when F stepped onto it. When an NP is granted
while no posted TLP of its domain is outstanding, ``cp_posted`` equals F at
once, and the model found the same hang for a read that arrives after F has run
half the sequence space on. The check is therefore "F has reached
``cp_posted``", made every cycle, not "F has just stepped onto it".

**The ingress barrier compare needs fewer live posted TLPs than half the
sequence space.** In ``order`` at numbers modulo 4 with three live posted TLPs,
an NP enqueued behind them has a barrier three ahead of the granted count, the
half-range compare reads it as met, and the NP passes the posted TLPs. At full
size a domain can hold at most 1,024 live tags, fewer than 2,048, so the rule
holds, and the run uses numbers modulo 8. Any change that lets more than 2,047
posted TLPs of one domain wait at an ingress breaks it.

**Go-back rules for ``ins_seq``.** After a deny, answers still due for later
requests of the stream are counted as stale and must all be denies (a grant
among them is an error and is asserted in the RTL). The retry of the denied
TLP can be sent before the stale answers return, because answers come back in
request order.

**Binding keeps grant order per plane.** The reorder buffer finds the next TLP
of a stream at the head of one of its per-plane lists only if each plane
receives a stream's TLPs in sequence order. ``ins_seq`` must therefore push
bound TLPs of one stream to the ready FIFOs in grant order.

**Class caps must leave room for the largest posted TLP (reasoning).** The
floor is shared by all classes of a source, so NP TLPs held by zero credits can
fill it. Posted progress then rests on the shared pool alone. The caps of every
(VC, class) other than the posted class of one VC, summed, plus 9 cells must
not exceed the shared pool less the bank-placement margin, or a 9-cell write
can be denied for ever.

Tests from the findings
-----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
     - Where
   * - NP behind a blocked NP head
     - Two reads of one stream reserved, the output NP queue held full, more
       than 2,048 posted writes of the same source released, then the writes
       stop and the credits return. Both reads must leave.
     - ``ins_reseq`` unit test and the top-level corner case with NP credits
       held at zero
   * - Checkpoint closing with nothing outstanding
     - A read reserved while no posted TLP of its source is outstanding, held
       on a plane while more than 2,048 posted writes cross, then writes stop.
       The read must leave.
     - ``ins_reseq`` unit test
   * - Ingress compare range
     - A read enqueued behind many posted writes whose grants are held back.
       The read must not be requested before they are granted.
     - ``ins_seq`` unit test ``test_np_waits_for_posted``
   * - Go-back
     - Denies with requests outstanding, retries, stale answers.
     - ``ins_seq`` unit test ``test_go_back``
