Performance
===========

The switch is measured at full size (16 ports, 4 planes) by the measurement runs of the top-level testbench, each a test of ``tb.test_perf`` on the simulator. ``make perf`` runs all of them, together with the other full-size modules, and prints the delivered fraction and latency lines of each run. Every run offers a fixed traffic pattern, lets it warm up for 2,000 cycles and then measures delivered bytes, rates or latencies over a window.

The next two sections give the figures measured at commits 0c51bb3 and 6048851, and the one after them those of earlier commits of the same design. The Results section further down describes the design before the storage revision, at commit 83212bf (the run with plane 0 disabled was made on an earlier commit of that design). That design held back 198 of the 512 cells of each reorder buffer and output queue and 390 of the 1,024 cells of each ingress buffer as bank-placement margin, which left the reorder buffer's shared pool 58 cells, and its planes had no output credits, so its figures show where that design lost throughput, not what the current one delivers.

Runs at 0c51bb3
---------------

The runs with plane 0 and plane 3 disabled were repeated at commit 0c51bb3, which holds the output unit's cell lists and 12-place window, the reorder buffer's list tails and reservation pick stage, and the top-level and shared-unit changes, but not yet the sequencing unit's banked tables or the raised posted header credits. Both delivered 96.29% of the offered load against 95% (``make build/perf/top/tb.test_perf/test_all_to_all_plane0_disabled.ok`` and ``..._plane3_disabled.ok``), and senders waited for ingress credits in about 42% of port cycles of the last window. No other run was repeated on this revision.

Runs at 6048851
---------------

The runs below were made at commit 6048851 with seed 1, on a shared machine with one to three runs at a time. Each is one test of ``tb.test_perf`` on the simulator, run alone with the command that ``make build/perf/top/tb.test_perf/<test>.ok`` runs (see Running a measurement).

.. list-table::
   :header-rows: 1
   :widths: 34 36 10 20

   * - Run
     - Measured
     - Target
     - Make target
   * - All-to-all 256-byte writes at line rate, plane 0 disabled
     - 96.34% of offered load
     - 95%
     - ``test_all_to_all_plane0_disabled.ok``
   * - The same, plane 1 disabled
     - 96.44% of offered load
     - 95%
     - ``test_all_to_all_plane1_disabled.ok``
   * - The same, plane 2 disabled
     - 96.45% of offered load
     - 95%
     - ``test_all_to_all_plane2_disabled.ok``
   * - Hot domain over a 50% background, adaptive, per profiler window
     - 50.0%, 86.8%, 100.0%, 99.8%, 100.3% and 100.0% of line rate, first above 90% over 256 cycles at cycle 3,509
     - 90% from the second window
     - ``test_hot_domain_adaptive.ok``
   * - 64-byte reads at 70% load, adaptive, p99 latency
     - 521 cycles (p50 93), with 161,411 TLPs delivered in the window and 2,121 still inside at its end
     - 160
     - ``test_read_latency_p99.ok``

The three runs with a plane disabled now meet their target, and their expected-failure marks were removed. With plane 1 or plane 2 disabled, the other planes carried 13.00 to 13.06 cells a cycle with the same stage figures as the plane 0 run below. The run with plane 3 disabled, the line-rate, adaptive and staggered all-to-all runs, the pinned hot-domain run and ``test_single_stream_reservations`` were not repeated at 6048851.

64-byte reads
~~~~~~~~~~~~~

The p99 is more than twice the 222 cycles measured at 4cf1ce2. The switch accepted 16.1 TLPs a cycle of the 21 offered (161,411 in the 10,000-cycle window), and the rest waited at the senders for credits, which the latency does not count.

A second run with the same traffic and seed added a per-TLP probe to the testbench, which is not kept in the repository. It identifies every TLP at the unit ports by its source, destination, VC, class and sequence number, and times it at its first reservation request (``u_seq.o_resv_req``), its grant (``u_reseq.o_resv_rsp``), the plane grant of its (plane, ingress, egress) pair (``o_grant``, ``o_grant_dst``, matched to the pair's next first cell, because a pair starts its TLPs in grant order), its first cell into and out of the plane, its last cell out of the plane, and its first cell copied to the output queue (``u_reseq.o_tx_cell``). The scoreboard gives its first beat in and first beat out. The run printed the same p50 and p99 as the test. The table gives the mean cycles per stage of the 159,301 TLPs that entered after the warm-up and left within the window, grouped by their latency.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Stage
     - All
     - p50 and below
     - p90 to p99
     - p99 and above
   * - Ingress: first beat in to first reservation request
     - 9.8
     - 9.4
     - 11.2
     - 31.1
   * - Reservation: first request to grant
     - 3.8
     - 3.0
     - 7.7
     - 27.4
   * - Binding and the queue behind earlier TLPs of the same plane pair
     - 78.6
     - 11.1
     - 288.6
     - 518.2
   * - Head of the pair's queue to its plane grant (matcher wait)
     - 11.8
     - 8.8
     - 14.9
     - 15.3
   * - Ingress reader: plane grant to first cell into the plane
     - 4.3
     - 4.2
     - 4.3
     - 4.3
   * - Plane, first cell in to first cell out, and the remaining cells
     - 3.4
     - 3.4
     - 3.4
     - 3.7
   * - Release and copy: last cell into the reorder buffer to first cell copied
     - 8.8
     - 8.8
     - 8.8
     - 8.8
   * - Output queue and transmit: first cell copied to first beat out
     - 10.3
     - 10.3
     - 10.4
     - 10.4
   * - Total
     - 130.8
     - 59.0
     - 349.3
     - 619.2
   * - Reservation denies per TLP
     - 0.06
     - 0.00
     - 0.33
     - 1.37

The tail is the queue of one (plane, ingress, egress) pair at the ingress. In this run every ordering domain is bound to its primary plane alone, because uniform traffic never takes a bucket over the planner's tolerance, and the primaries give planes 0 to 2 four of each port's fifteen destinations and plane 3 three. Plane 3 carried 20.2% of the TLPs and none of the 1,603 in the tail. A pair carries a read stream and a completion stream, together 0.0875 TLPs a cycle or one every 11.4 cycles, and its head waits 11.8 cycles on average for its grant, so the pair queue runs at or past saturation and grows through the window.

The head waits because the plane inputs are saturated. Every input of planes 0 to 2 requests in every sampled cycle, yet a plane issues 4.25 to 4.32 grants a cycle, 0.27 per input, where this traffic needs 0.35 per input on planes 0 to 2 (5.6 grants a cycle a plane). An input keeps at most two granted TLPs, so by Little's law each grant holds an input slot for 2 / 0.27 = 7.4 cycles. Of these, 4.3 pass between the grant and the first cell at the plane, against the 2 of the architecture's ingress read budget, and about 2 carry the cells of the average TLP (1 for a read, 3 for a completion). The stage report agrees: inputs of planes 0 to 2 carry a cell in 63% of cycles, are idle with a request in 37%, and 48% of outputs are idle while requested.

These changes would each move the limit. The first two raise what one input can carry, the third spreads the demand.

* Read the first cell of the head TLP of every non-empty (plane, egress) ready FIFO ahead of its grant, into the reader's prefetch FIFO, so that a grant only switches that cell onto the connection. With 2 cycles from grant to first cell an input sustains about 2 / 5.1 = 0.39 TLPs a cycle.
* Let a plane input hold three granted TLPs, which the ingress reader must then stream. At 7.4 cycles a slot that is 0.41 TLPs a cycle.
* Spread small TLPs of an adaptive VC over every accepting plane, or bind each TLP to the plane whose ready FIFO for its egress is shortest at its ingress. The reorder buffer restores order either way. The busiest plane input then needs 0.33 TLPs a cycle instead of 0.35, and one pair's queue on a plane carries a quarter of its traffic.

Reservations add to the tail but do not set it. 5.8% of the sampled answers were denies, 2,485 of them for completions and 35 for reads, and they fall on a few egresses (1,058 at egress 8, 754 at egress 3, 271 at egress 15). A completion in the tail was denied 2.38 times on average, which cost it 45 cycles in reservations and 47 before its first request, because the later TLPs of a denied stream wait for the retry. A completion's reservation is held from its grant while it waits in the pair queue, so at the egresses whose pairs are most backed up a source's floor (16 cells, five 3-cell completions) and the completion class's share of the pool fill. These denies should fall with the pair queue.

The egress path takes the same 19 cycles for every TLP, 8.8 from the last cell into the reorder buffer to the first cell copied and 10.3 from there to the first beat out. The architecture's idle-completion budget gives these steps about 15 cycles (reorder write 3, release 2, copy 3, transmit 4, and 3 for the last cells and a segment-1 start). This is not part of the p99 miss, but it is a fifth of the p50.

All-to-all with plane 0 disabled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Planes 1 to 3 carried 13.01 to 13.02 cells a cycle each over the whole measurement, against the 12.8 that 95% needs. Every input of those planes requested in every sampled cycle, and an ingress showed 9.0 non-empty ready FIFOs, three a plane, where a run at de9b4a9 showed 1.2 a plane and 13.3 to 15.2 requesting inputs. The ingress now keeps every plane input supplied. Reservations were denied in 0.5% of answers, the reorder buffers held 34 cells per egress on average (at most 52), the release copy ran at 2.42 to 2.47 cells a cycle, the output queue never lacked room, and the transmitters sent a beat in 70% of cycles. The senders found the ingress out of posted credits in 42.2% of port cycles.

What is left of the loss is in the planes. Inputs carry a cell in 85% of cycles and are idle with a request in 15%, and outputs are idle while requested in 19%. A request had waited 63 cycles or more in 81% to 99% of cycles, up to 116 cycles, so each plane's single aging claim is held almost all the time. The plane bench showed the claim costing little at 4 TLPs queued per input (see All-to-all below), so the end phase of 9-cell TLPs, described there, remains the main loss.

Hot domain
~~~~~~~~~~

The hot domain misses only in the second window. It first ran above 90% over 256 cycles 1,461 cycles into that window, where the architecture expects the planner to spread it within about 40 cycles of the window's start.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure (stage report)
     - Window 1
     - Window 2
     - Window 3
   * - Hot stream (1 to 2) denies in sampled answers
     - 219 of 349
     - 175 of 350
     - 1 of 184
   * - Reorder buffer of egress 2, mean cells
     - 24
     - 35
     - 33
   * - Release copy of egress 2, cells a cycle
     - 1.28
     - 2.08
     - 2.55
   * - Hot ingress posted data credits held, of 320
     - 311
     - 265
     - 140
   * - Longest plane request wait, cycles
     - 32
     - 36
     - 31

In windows 1 and 2 the hot stream's requests are denied while the egress's reorder buffer holds only 24 to 35 cells, so the reserved space is held by TLPs that have not reached the egress. The planes are lightly loaded (4 to 6 cells a cycle, no request older than 36 cycles). The figures fit the following cause, which a probe of the reservations held per plane would have to confirm. In window 1 the stream is bound to its primary plane, which carries at most 0.11 TLPs a cycle (40% of line rate), and its reservations, granted ahead of the plane, fill with TLPs waiting in that plane's ready FIFO. When the plan spreads the bucket, those TLPs stay bound to the primary plane, so new requests are denied until they drain, and each deny stops the stream until its retry. A limit on the reserved TLPs of one stream that wait in one plane's ready FIFO, or binding a TLP to its plane only when it reaches the head of its stream's queue, would keep the reservations free for the spread planes.

Earlier runs of the current design
----------------------------------

The runs below were made with seed 1, most of them at commit 96ab8d3. The hot-domain run was repeated at 65be07e with the round-robin claimant, and the read run at 4cf1ce2 with the plane's output swap. The later changes (the chained commit of the release, the sequencing unit's parity lists and immediate retry, five plane credits, the ingress buffer's local queues in RAM) have not been measured by ``make perf``, alone or joined, except the hot-domain run at 415568f, so the other figures below are not those of the current design.

.. list-table::
   :header-rows: 1
   :widths: 44 26 10 20

   * - Run
     - Measured
     - Target
     - Make target
   * - All-to-all 256-byte writes at line rate, pinned
     - 100.09% of offered load
     - 97%
     - ``make perf`` (``test_all_to_all_line_rate``)
   * - The same, adaptive
     - 100.10%
     - 97%
     - ``make perf`` (``test_all_to_all_adaptive``)
   * - The same, destinations staggered, 8,000 cycles
     - 100.06%
     - 97%
     - ``make perf`` (``test_all_to_all_staggered``)
   * - The same as the first, plane 0, 1, 2 or 3 disabled
     - 92.93%, 93.07%, 92.80%, 92.85%
     - 95%
     - ``make perf`` (``test_all_to_all_plane0_disabled`` to ``plane3``)
   * - Hot domain over a 50% background, adaptive, from the second window on
     - 75.7% to 77.6% of line rate at 415568f (current design), 69.8% to 71.2% at 96ab8d3 and at 65be07e
     - 90%
     - ``make perf`` (``test_hot_domain_adaptive``)
   * - The same, pinned
     - 37.8% to 39.1% of line rate
     - printed
     - ``make perf`` (``test_hot_domain_pinned``)
   * - 64-byte reads at 70% load, p99 latency
     - 222 cycles (p50 58) at 4cf1ce2, 230 (p50 58) at 96ab8d3
     - 160
     - ``make perf`` (``test_read_latency_p99``)
   * - 64-byte completion through an idle switch
     - 43 cycles (segment 0), 45 (segment 1), full size, at 415568f
     - 48
     - ``make test`` (``test_completion_latency``)

The all-to-all figure was 48.82% on the design before the fix described next, and the hot domain reached 49.3% to 49.5% of line rate.

Release copy and output queue room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On that design every egress copied only 1.1 to 1.3 cells a cycle into its output queue, against the 2.53 that line rate needs. The copy itself was not slow. The output queue reported its room as its free cells, but never more than its free descriptors (16 per queue), so with one or two TLPs queued the room was 14 or 15 cells although over 100 cells were free. The reorder buffer releases a TLP only when the room less the cells it has released and not yet handed over covers it, so only one 9-cell TLP was ever in the copy, and each took about seven cycles from release to its last cell. The room at the port never fell below 9 cells, so the stage report did not show it, and the copy's old unit test drove the room at 512 cells, so it never met the cap.

Now the reorder buffer never holds more than 12 released TLPs whose first cell has not reached the output queue (``COPY_FLIGHT_TLPS``), and the output queue reports its whole cell room while 12 or more of its descriptors are free. ``test_copy_rate`` (``make test``) reproduces the old limit at the unit level with a model of the output queue. It measured 1.23 cells a cycle before the fix and measures 3.33 after it.

All-to-all
~~~~~~~~~~

In ``test_all_to_all_line_rate`` every egress now copies 2.51 to 2.55 cells a cycle, no reservation is denied, the reorder buffer holds 38 to 41 cells per egress on average (at most 67 to 74) and the output queue 30 to 33. Planes 0 to 2 carry 10.8 cells a cycle each and plane 3, which pinned primaries give three of every port's fifteen destinations, 8.1. No request waits 63 cycles for the plane, and the transmitters send a beat in 71% to 73% of cycles. The senders found the ingress out of posted credits in 24.4% of port cycles.

With plane 0 disabled (``test_all_to_all_plane0_disabled``) the three other planes carry 12.44 to 12.60 cells a cycle each, against the 12.8 that 95% needs. A run at de9b4a9, stopped after window 5 of 10, shows where the cycles go. 81% to 83% of plane inputs carry a cell, 16% to 18% are idle with a request, and outputs are idle while requested in 17% to 20% of cycles. Only 13.3 to 15.2 of the 16 inputs of a plane request at all, and an ingress shows 3.3 to 3.8 non-empty ready FIFOs over the three planes, about 1.2 a plane. In the plane's own bench the same destination order with one TLP always queued at every input gives 13.60 cells a cycle, and with each new TLP appearing 6 to 18 cycles after a slot frees it gives 12.78 with 12.8 inputs requesting. The ingress therefore shows a plane too few requests, and the matcher is not the main loss. What is left in the plane is the phase of TLP ends. With 9-cell TLPs to random outputs and 4 queued per input, 46% of grants pair a port that is already empty with a port 4 cells from its end, which then idles for those cycles. Matching ahead by end phase, priority for ports near their end, and a second TLP for an output whose head waits each changed the bench throughput by less than the spread of about 0.15 cells a cycle between runs. The aging claim costs little. With the age limit raised so that no claim was taken, the bench gave the same throughput at 4 TLPs queued (12.43 against 12.44). The plane's output swap never acts on 9-cell traffic, and the all-to-all runs were not repeated with it.

Hot domain
~~~~~~~~~~

In ``test_hot_domain_adaptive`` the hot domain reached 48.6%, 69.8%, 70.8%, 70.7%, 70.7% and 71.2% of line rate in the six profiler windows, the same at 96ab8d3 and at 65be07e. The round-robin claimant does not change it, because the hot stream is the only source at its egress and so is its own claimant. The release copy is not the limit: the hot egress copies 1.71 cells a cycle and its output queue always has room. 709 of the hot stream's 1,375 sampled reservation answers are denies. The planes carry 3.6 to 5.0 cells a cycle and no request waits more than 32 cycles.

Temporary probes in the reorder buffer, not kept in the repository, counted every answer at the hot egress from cycle 4,096 to 15,184 of a run at de9b4a9 (the run command of Running a measurement, ``COCOTB_TEST_FILTER=test_hot_domain_adaptive``). Egress 2 carries only the hot stream, 256-byte writes of 9 cells.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Requests at egress 2
     - 4,445
   * - Grants
     - 2,214 (277 from the floor, 1,937 shared)
   * - Denies for the posted VC0 cap (free space short of 9 cells)
     - 553
   * - Denies of requests behind an earlier deny (deny state)
     - 1,678
   * - Denies for the floor, pool, window, claimant or not picked
     - none
   * - Space the stream can hold
     - 72 cells: one TLP in its 16-cell floor, seven under the cap of 63
   * - Grant to first cell, last cell, release and return of the space
     - 11.2, 19.4, 23.7 and 31.7 cycles (mean, return at least 29)
   * - Space held, time average
     - 56.8 of 72 cells, all 72 held in 16% of cycles
   * - Deny decision to the retry at the egress
     - 11 cycles in 542 of 553 denies, at most 14
   * - Granted retry to the next new request at the egress
     - 6 cycles in all 553

Every deny that is not a deny-state deny is a cap deny. The accounting holds a TLP's 9 cells from its grant to the return of its space, 31.7 cycles, while the buffer itself holds them for only the last 12 or so. If the stream reserved every returned cell at once, it could turn its 8 TLPs over at 8 / 31.7 = 0.252 TLPs a cycle, 89.8% of line rate. It holds 56.8 cells on average instead, 0.199 TLPs a cycle or the 71% measured, because each cap deny stops the stream for about 17 cycles at the egress: 11 to the retry, then 6 more because only the retry is outstanding until its grant returns to the ingress.

The sequencing unit now retries a first deny at once and sends the TLPs behind it right after. In its unit test a single deny costs the stream 5 cycles of grants instead of about 15, and at the egress the deny-to-retry time should drop from 11 cycles to about 5 and the 6 cycles after a granted retry to 1. On the current design (415568f) the hot domain reached 50.7%, 75.7%, 77.6%, 77.4%, 76.9% and 76.4% of line rate in the six windows, with 1,360 denies in 2,017 sampled answers of the hot stream, all at egress 2, and the retry is the change on that path.

Even with no loss to retries the stream would only just reach 90%, because one stream can hold 72 cells at one egress. The data class cap of 63 is a static quarter of the 256 shared cells, and the four data caps and two NP caps add up to exactly the pool. Sharing the pool dynamically would let a busy class take what the others do not use and still keep, for every class, room for its largest TLP G (9 cells, or 2 for NP) whatever the others hold. One rule that does this charges each (VC, class) at least G and grants n cells to class c only while S - Σ max(held, G) ≥ max(0, n - max(0, G\ :sub:`c` - held\ :sub:`c`)), where held counts a class's shared grants and its claim and S is the shared pool. It is not built, because it changes the specification's cap rule and the reference model's cap check and adds a six-term sum to the decision, which would need a register stage.

64-byte reads
~~~~~~~~~~~~~

In ``test_read_latency_p99`` at 4cf1ce2, with the plane's output swap, the switch delivered 159,537 TLPs in the 10,000-cycle window with 1,157 still inside at its end, at p50 58 cycles and p99 222 against 160. At 96ab8d3 it delivered 155,614 at p99 230. Planes 0 to 2 carried 8.0 to 8.2 cells and 4.1 to 4.4 grants a cycle, against 7.7 to 8.0 cells and 4.0 to 4.3 grants before the swap.

The p99 is set by the wait for a plane grant. In every window 15.6 to 15.9 of the 16 inputs of planes 0 to 2 hold a request, and an ingress shows about 9.5 non-empty ready FIFOs over the four planes. The planes issue 4.1 to 4.4 grants a cycle against the 5.3 that the traffic needs, 48% of outputs sit idle while requested, and requests wait 63 cycles or more in 6% to 13% of cycles. Reservations are denied in 1% of answers, the reorder buffers hold 15 to 17 cells, and the output queues never lack room. The swap lets an output take its younger granted TLP first when only that TLP's input waits for it, which raises a plane's small-TLP rate from 4.58 to 4.90 grants a cycle in ``test_plane.small_tlp_throughput`` (``make test``). 27% of input cycles still wait for an output busy with another TLP, because the ingress reader streams granted TLPs in grant order. A third granted TLP per input, or reading out of order at the input, would need a change to the ingress reader that is not built.

Running a measurement
---------------------

You run every measurement with ``make perf``. An all-to-all run takes about 23 minutes on the simulator, a hot-domain run about 12 and the read-latency run about 10 (the plane-0, hot-domain and read-latency runs took 27, 11 and 20 minutes at 6048851 on a machine shared with other runs), so the eleven runs of ``tb.test_perf`` take about three and a half hours on one core. To run a single one, you name the test after the module:

.. code-block:: sh

   make build/perf/top/tb.test_perf/test_read_latency_p99.ok

The log goes to ``build/perf/top/tb.test_perf/test_read_latency_p99/sim.log``, and make prints the delivered fraction, latency and window lines at the end. The target passes when cocotb reports the test as passed, which for a test marked as an expected failure means that it missed its target.

Stage report
------------

Every run prints a stage report per window (2,000 cycles for the all-to-all runs, one profiler window of 2,048 cycles for the hot-domain runs) and one for the whole measurement. The report reads the switch's ports and the ports of the unit instances only (``g_port[p].u_seq``, ``u_reseq``, ``u_tx``, ``u_ibuf`` and ``g_plane[k].u_plane``), so it keeps working for any unit whose ports keep their names. Reservation, plane and egress signals are sampled one cycle in four, so rates are means over the samples and deny counts are sample counts. The age of each plane request is tracked in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Line
     - Read from
     - Meaning
   * - reservations
     - ``u_seq.o_resv_req``, ``u_reseq.o_resv_rsp``
     - Requests (with retries), grants and denies per stream
   * - ingress credits held
     - ``o_rx_fc_pd`` and the sender's consumed count
     - Posted VC0 data credits held by TLPs still in the ingress buffer
   * - ready TLP
     - ``u_ibuf.o_plane_empty``
     - The ingress has a reserved TLP in a ready FIFO of some plane
   * - plane k
     - ``i_req``, ``o_grant``, ``i_cell``, ``o_cell_ready``, ``o_cell``
     - Cells a cycle out of the plane, inputs carrying a cell, inputs with a request and no cell, inputs with a request and not connected, outputs with no cell while some input requests them
   * - requests waiting 63 cycles or more
     - ``i_req``, ``o_grant``, ``o_grant_dst``
     - Requests old enough to take the plane's aging claim
   * - reorder depth, release copy
     - ``u_reseq.o_depth``, ``u_reseq.o_tx_cell``
     - Cells held per egress and VC, cells copied to the output queue a cycle
   * - output queue
     - ``u_tx.o_depth``, ``u_tx.o_room``, ``u_tx.o_cell_ready``
     - Cells held, room short of a 9-cell TLP, release copy held back
   * - transmit
     - ``o_tx_valid`` and the partner's credits
     - Beats sent, idle cycles with cells queued, partner short of posted credits

The report grew while the runs were made. ``test_all_to_all_line_rate`` ran without the request-age, ingress-credit and ready-TLP lines, ``test_hot_domain_adaptive`` without the ingress-credit and ready-TLP lines, and ``test_hot_domain_pinned`` without the ready-TLP line. The plane lines are read at the plane boundary, so they do not tell a matcher loss from a gap left by the ingress reader. The report decodes the packed request, response and cell types with bit positions taken from ``rtl/ins_pkg.sv``, so a change to those types must be followed in ``dv/tb/stages.py``.

Results before the storage revision
-----------------------------------

==================================================== ====================== ======== ======================================
Run                                                  Measured               Target   Make target
==================================================== ====================== ======== ======================================
All-to-all 256-byte writes at line rate, pinned      80.61%                 97%      ``make perf`` (``test_all_to_all_line_rate``)
The same, adaptive                                   80.64%                 97%      ``make perf`` (``test_all_to_all_adaptive``)
The same, destinations staggered, 8,000 cycles       86.98%                 97%      ``make perf`` (``test_all_to_all_staggered``)
The same as the first, plane 0 disabled              68.58%                 95%      ``make perf`` (``test_all_to_all_plane0_disabled``)
The same, plane 1 disabled                           68.93%                 95%      ``make perf`` (``test_all_to_all_plane1_disabled``)
The same, plane 2 or 3 disabled                      not run                95%      ``make perf`` (``test_all_to_all_plane2_disabled``, ``plane3``)
Hot domain over a 50% background, adaptive           17.0% to 17.4%         90%      ``make perf`` (``test_hot_domain_adaptive``)
The same, pinned                                     17.0% to 17.4%         printed  ``make perf`` (``test_hot_domain_pinned``)
One stream alone at line rate                        17.6% of line rate     printed  ``make perf`` (``test_single_stream_reservations``)
64-byte reads at 70% load, p99 latency               270 cycles (p50 65)    160      ``make perf`` (``test_read_latency_p99``)
==================================================== ====================== ======== ======================================

The egress side (output queue, link credits and transmitter) is never the limit in these runs. The all-to-all runs are capped by what a plane can carry, the hot-domain runs by the reorder buffer's admission of one stream, and the read run by the rate at which a plane starts TLPs.

All-to-all, pinned
~~~~~~~~~~~~~~~~~~

``test_all_to_all_line_rate`` sends 256-byte posted writes from every port to every other port at line rate (78.75 bytes a cycle) and measures 20,000 cycles. It delivered 80.61% of the offered load, and the senders found the ingress out of posted credits in 51.1% of port cycles.

================================== ==========================================================
Stage                              Figure
================================== ==========================================================
Reservations                       4.39 requests a cycle, 0.75 of them retries, 17.9% of
                                   answers denied, all posted VC0
Plane cells a cycle (planes 0-3)   8.75, 8.74, 8.66, 6.51 (32.7 in all, against 40.5 at line
                                   rate)
Plane inputs, request and no cell  15%, 19%, 29%, 12%
Plane outputs idle while requested 15%, 22%, 35%, 11%
Requesting inputs a cycle          5.6, 8.0, 12.6, 2.8
Reorder buffer per egress          35 cells on average, at most 65 to 73, of 512
Release copy                       2.02 to 2.07 cells a cycle per egress
Output queue                       19 cells on average, never short of room, never holding
                                   the release copy back
Transmit                           beats in 59% of cycles, idle with cells queued in 41%,
                                   partner never short of credits
================================== ==========================================================

The egress side is not the limit. The output queue always has room and the link partner always has credits. The queue holds about two TLPs of cells on average, and the transmitter is idle with cells queued in 41% of cycles, which fits a TLP becoming eligible only once all its cells are written. The planes carry 32.7 cells a cycle against the 40.5 that line rate needs, while each plane input carries a cell in only 46% to 63% of cycles. Plane 3 carries less because pinned primaries give it 3 of every port's 15 destinations and the others 4. The rest of the loss is at the planes. 12% to 29% of input cycles and 11% to 35% of output cycles have a waiting request and no cell. A connection lasts a whole TLP, and an input or output takes its next TLP only in grant order, so a pair that could move often waits for another.

The ingress buffer is full half of the time. A port advertises 192 posted VC0 data credits, twelve 256-byte writes, and holds 184 of them on average, about 11.5 writes. At 80.6% a port delivers 0.227 TLPs a cycle, so by Little's law a write spends about 51 cycles in the ingress buffer, where 41 would be needed for line rate. That time is reservation, binding, the wait for a plane connection and nine cycles of cells. Reservations are denied in 17.9% of answers, because a source's floor of 16 cells at an egress takes one 9-cell TLP and the posted VC0 cap of the shared pool (13 cells) one more for the whole egress, so a second TLP of a pair usually waits. Denies are uneven over the egresses (116 to 484 sampled per egress) and move from window to window.

The pattern adds to this, because every port walks the destinations in the same order from the same start, so most ports send to the same one or two egresses at any moment. ``test_all_to_all_staggered`` offers the same load with each port starting from its own offset, so that the targets form a permutation at every step. It delivered 86.98% over 8,000 cycles. Denies fell to 8.5% of answers, spread evenly, the reorder buffer held 40 cells per egress on average (at most 62), and the senders still found the ingress out of credits in 47.0% of port cycles. The ingress held 183 of its 192 posted credits on average, so a write stayed about 47 cycles where 41 would be needed.

Plane 2 is the weakest plane in both patterns. In the staggered run an input of plane 2 that is connected and has a request carries no cell in 30% of its cycles, against 7%, 7% and 2% on planes 0, 1 and 3. Plane 2 then has 11.8 requesting inputs a cycle (3.3 to 3.6 on planes 0 and 1) and leaves 30% of its outputs idle while requested. In the pinned run it is the most backlogged plane in all ten windows. Its ports do not show whether the ingress reader for plane 2 or the credits of its outputs leave these gaps.

A saturated plane carries about 9.3 cells a cycle of 9-cell TLPs, about one grant a cycle with 11 to 15 requesting inputs. That is 58% of its 16 ports, where the architecture's budget counted on a plane port carrying up to 0.84 of a cell a cycle with one plane disabled. In the staggered run planes 0 to 2 carry 9.3 to 9.4 cells a cycle. Pinned primaries give planes 0 to 2 four of every port's fifteen destinations, so at 9.3 cells a cycle each the four planes deliver at most about 35 cells a cycle, 86% of line rate, which is what the staggered run reaches. A plane would have to carry about 10.5 cells a cycle for four planes to reach 97% in pinned mode.

``test_all_to_all_adaptive`` delivered 80.64% with the same stage report. Each domain carries a fifteenth of line rate, about 5 bytes a cycle, far below the planner's threshold of 16, so every row keeps its primary plane alone. This run also tracked request ages: on plane 2 a request had waited 63 cycles or more in 41% of cycles, up to 104 cycles, and such a request takes the plane's single aging claim, which keeps one input and one output for each other until both are free. The claim was therefore held on plane 2 most of the time, although the plane's ports cannot show it directly. On the other planes such waits were rare (0% to 3% of cycles).

With plane 1 disabled (``test_all_to_all_plane1_disabled``) the switch delivered 68.93% against 95%. Planes 0, 2 and 3 carried 9.25 to 9.31 cells a cycle each, 27.9 of the 40.5 that line rate needs, which is 69%, and the aging claim was active on plane 3 in 61% of cycles and on plane 0 in 33%. Three planes would each have to carry about 12.8 cells a cycle to reach 95%. With plane 0 disabled (``test_all_to_all_plane0_disabled``) the switch delivered 68.58%, and the senders waited for ingress credits in 59.4% of port cycles. That run was made before the stage report existed.

Hot domain
~~~~~~~~~~

In ``test_hot_domain_adaptive`` and ``test_hot_domain_pinned``, port 1 sends 256-byte writes to port 2 at line rate, and every other port sends 50% of line rate to every port except port 2. The hot domain reached 17.0%, 17.4%, 17.4%, 17.2%, 17.4% and 17.4% of line rate in the six profiler windows, in both modes. The two runs were identical cycle for cycle. The hot domain's profile, about 13.5 bytes a cycle, never exceeds the planner's threshold of ``TOLERANCE`` × ``PROF_WINDOW`` / 2 bytes a window (16 bytes a cycle at the reset tolerance of 32), so its bucket is never given a second plane, and an adaptive lookup returns the primary plane as a pinned one does. Adaptive mode can only start to help once a domain already runs above 20% of line rate.

The stage report shows the same in every window. 88% of the hot stream's reservation requests are denied (1,309 of 1,485 sampled answers). The reorder buffer of egress 2 holds 5 cells on average and never more than 12, and its release copy runs at 0.45 cells a cycle, 18% of the 2.53 that line rate needs, while the hot ingress holds 191 of its 192 posted credits all the time. The planes are lightly loaded (3.3 to 4.9 cells a cycle each, no request older than 45 cycles), and the background egresses deliver their offered load.

``test_single_stream_reservations`` isolates the cause. Port 1 sends to port 2 at line rate with no other traffic. The stream holds 9 to 17 reserved cells in 61% of cycles and 18 in the rest, never more, because its floor of 16 cells and the posted VC0 cap of 13 shared cells admit exactly two 9-cell TLPs. 1,453 of its 1,651 requests are denied. It releases 0.44 cells a cycle, 17.6% of line rate, and holds 13.1 cells reserved on average, so a reservation lasts about 30 cycles from grant to release, where line rate would need about 75 cells reserved. The hot-domain figure is therefore set by the reorder buffer's admission of one source (floor plus class cap, about 29 cells) and the hold time of a reservation, not by the planes or the balancer. Meeting 90% needs about 68 cells of reorder buffer for one stream, or a hold several times shorter. The shared pool of 58 cells of that design could not give it. Adaptive mode spreads only a domain that already runs above the tolerance (16 bytes a cycle at reset), which a stream limited by its reservations never reaches, so with the reset settings adaptive and pinned runs behave the same.

64-byte reads at 70% load
~~~~~~~~~~~~~~~~~~~~~~~~~

In ``test_read_latency_p99`` every port issues 64-byte reads to random other ports with a chance of 0.656 a cycle, 70% of line rate in completion bytes, and every port answers with 64-byte completions, 1.31 TLPs and about 2.6 cells a cycle per port into the planes. 10,000 cycles are measured. The test prints p50 and p99 at the end of the window, counting the TLPs still inside with the time they have waited so far, and empties the senders' queues before the drain. It measured p50 65 cycles and p99 270 cycles against 160, over 140,707 TLPs delivered in the window and 1,174 still inside at its end. Latency is counted from a TLP's first beat in, so it covers only what the switch accepted, 0.88 TLPs a cycle per port of the 1.31 offered. The rest waited at the senders for credits.

The stage report below is that of an earlier run of the same window, which was stopped during its drain.

================================== ==========================================================
Stage                              Figure
================================== ==========================================================
Reservations                       16.2 requests a cycle, 12.8% denied, nearly all
                                   completions
Plane cells a cycle (planes 0-3)   6.98, 6.99, 6.96, 5.27 (26.2 in all, against about 42
                                   offered)
Grants a cycle (planes 0-3)        3.69, 3.77, 3.77, 2.81
Requesting inputs a cycle          15.5, 15.7, 15.8, 10.4 of 16
Plane outputs idle while requested 53%, 54%, 55%, 41%
Requests waiting 63 cycles or more in 7%, 13%, 15%, 0% of cycles, longest wait 82 to 91
                                   cycles
Reorder buffer per egress          14 to 15 cells on average, at most 35
Release copy                       1.61 to 1.70 cells a cycle per egress
Output queue and transmit          never short of room or credits, beats in 72% of cycles
================================== ==========================================================

The switch accepts about two thirds of the offered TLPs, and the senders' queues grow for the whole window. Inside the switch the queues stay short, so the p99 of 270 cycles is set by the waits for a plane connection. The limit is the plane's grant rate. Almost every input of planes 0 to 2 has a request in every cycle, yet each plane issues only 3.7 grants a cycle and carries 7 cells a cycle, with more than half of its outputs idle while requested. With 1- and 3-cell TLPs a plane would need about 5.3 grants a cycle. An input holds at most two granted TLPs, and a connection starts only when its TLP is the oldest of both its input and its output, so a plane starts fewer TLPs a cycle than this traffic needs, and the 1.0 to 1.3 TLPs a cycle per port of the architecture's budget are not reached. The reorder buffer denies one completion reservation in eight, which adds retries, but it is far from full.
