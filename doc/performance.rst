Performance
===========

The switch is measured at full size (16 ports, 4 planes, port 0 upstream) by the measurement runs of the top-level testbench on the simulator. They are the tests of ``tb.test_perf``, which ``make perf`` runs, and the two one-cell write tests of ``tb.test_traffic``, which ``make test`` runs. Every run configures the bridges first, gives every link partner infinite credits and keeps ``i_tx_ready`` high, and draws its random choices from a generator seeded with the run's seed (1 unless you set ``SEED``).

Line rate is 78.75 bytes a cycle. A 256-byte posted write has a 4-dword header in every run, also towards the upstream port, so it counts as 280 bytes with its framing, and a port at line rate starts 0.28125 writes a cycle. A write counts as delivered in the cycle in which its first beat leaves the egress.

Measurement runs
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Traffic
     - Figure
   * - All-to-all (``test_all_to_all_line_rate``, ``_adaptive``)
     - Every port sends 256-byte writes at line rate. Each write's egress is drawn with equal chance from the other 15 ports. The adaptive run programs the notice vendor ID and sets VC0 adaptive first.
     - Writes delivered in the 20,000 cycles after a warm-up of 2,000, over the 90,000 offered in them. The run also prints the fraction of every 1,000-cycle slice.
   * - All-to-all, staggered (``test_all_to_all_staggered``)
     - As above, but the i-th writes of all ports form a random permutation with no fixed point, drawn anew for every i. Each port's egress stays uniform over the other 15, and no two ports send their i-th write to the same egress.
     - As above
   * - All-to-all, one plane disabled (``test_all_to_all_plane<k>_disabled``)
     - As the first, after plane k's bit of ``PLANE_ENABLE`` is cleared and ``PLANE_STATE`` reports it disabled, before any write is sent
     - As above
   * - Hot domain (``test_hot_domain_adaptive``, ``_pinned``)
     - Port 1 sends 256-byte writes to port 2 at line rate. Every other port sends at half line rate, each write to a port drawn with equal chance from every port but itself and port 2, so that port 2 carries the hot domain alone. VC0 is adaptive or pinned. ``PROF_WINDOW`` is written 0 and then 2048 just before the first write, which restarts the profiler's window count.
     - Bytes of the hot domain delivered in each of six 2,048-cycle windows counted from the cycle after the second ``PROF_WINDOW`` write, over 78.75 bytes a cycle. The adaptive run must reach 90% in every window from the second on.
   * - One-cell writes (``test_traffic.test_two_tlps_per_cycle``, ``_ingress``)
     - Port 3 sends 4,000 one-dword writes to ports 5, 6, 7 and 8 in turn, whose primary planes all differ. All are queued at once, and the sender reads every credit limit in every cycle, so it sends as soon as a credit returns.
     - TLPs a cycle after the first 1,000, as the TLP count over the cycles from the 1,001st to the last, both counted. The first test counts deliveries, the second the TLPs that the sequencing unit binds to a plane (``u_seq.o_ready`` of port 3). Both must reach 2.
   * - 64-byte reads (``test_read_latency_p99``)
     - Every port issues 64-byte reads to random other ports with a chance of 0.656 a cycle, 70% of line rate in completion bytes, with VC0 adaptive. Every port answers with 64-byte completions.
     - p50 and p99 of first beat in to first beat out over 10,000 cycles after 2,000, with TLPs still inside at the end counted at their wait so far

The hot-domain windows therefore match the profiler's own to within the cycles that the ``PROF_WINDOW`` setting takes to reach the balancer.

Results
-------

The all-to-all runs with pinned planes and the one-stream run below were made at commit 2db08a9, and the others at commit e2f124a, which differs from it in the planner's ``TOLERANCE`` reset value (16, was 32), the output and congestion units and the one-cell writes' sender. Every run used seed 1 on a shared machine with up to four runs at a time. A run whose result is an expected failure missed its target, and its test is marked as an expected failure. Every make target in the table is under ``build/perf/top/tb.test_perf/``, except the one-cell writes, which run with ``make TEST_SPLIT=top/sim/tb.test_traffic build/test/top/sim/tb.test_traffic/<test>.ok``.

.. list-table::
   :header-rows: 1
   :widths: 28 34 10 12 16

   * - Run
     - Measured
     - Target
     - Result
     - Make target
   * - All-to-all, every plane enabled, pinned
     - 99.47% (97.58% to 100.56% per slice)
     - 97%
     - pass
     - ``test_all_to_all_line_rate.ok``
   * - The same, adaptive
     - 99.52% (98.31% to 100.42% per slice)
     - 97%
     - pass
     - ``test_all_to_all_adaptive.ok``
   * - The same, staggered, pinned
     - 100.00% (99.51% to 100.38% per slice)
     - 97%
     - pass
     - ``test_all_to_all_staggered.ok``
   * - All-to-all, plane 0 disabled
     - 87.42% (85.87% to 88.29% per slice)
     - 95%
     - expected failure
     - ``test_all_to_all_plane0_disabled.ok``
   * - All-to-all, plane 1 disabled
     - 87.54% (85.58% to 88.29% per slice)
     - 95%
     - expected failure
     - ``test_all_to_all_plane1_disabled.ok``
   * - All-to-all, plane 2 disabled
     - 87.48% (85.98% to 89.67% per slice)
     - 95%
     - expected failure
     - ``test_all_to_all_plane2_disabled.ok``
   * - All-to-all, plane 3 disabled
     - 87.33% (86.33% to 88.84% per slice)
     - 95%
     - expected failure
     - ``test_all_to_all_plane3_disabled.ok``
   * - Hot domain, adaptive, per profiler window
     - 37.8%, 98.4%, 100.2%, 100.0%, 100.0% and 99.8% of line rate
     - 90% from the second window
     - pass
     - ``test_hot_domain_adaptive.ok``
   * - Hot domain, pinned, per profiler window
     - 37.8%, 39.1%, 38.7%, 38.7%, 38.4% and 38.7% of line rate
     - printed
     - printed
     - ``test_hot_domain_pinned.ok``
   * - One stream alone at line rate (port 1 to port 2, no other traffic, 4,000 cycles)
     - 39.6% of line rate released, 1,648 of 2,095 reservation requests denied, at most 135 cells reserved
     - printed
     - pass (it must hold two 9-cell TLPs at once)
     - ``test_single_stream_reservations.ok``
   * - One-cell writes, at the egress
     - 1.55 TLPs a cycle
     - 2
     - expected failure
     - ``test_two_tlps_per_cycle.ok``
   * - One-cell writes, bound at the sequencing unit
     - 1.57 TLPs a cycle
     - 2
     - expected failure
     - ``test_two_tlps_per_cycle_ingress.ok``
   * - 64-byte reads at 70% load, adaptive
     - p99 425 cycles, p50 81
     - 160
     - expected failure
     - ``test_read_latency_p99.ok``

All-to-all
~~~~~~~~~~

With every plane enabled the egresses copy 2.46 to 2.57 cells a cycle into their output queues, and the transmitters send a beat in 70% to 74% of cycles and never lack link credits. Planes 0 to 2 carry about 10.8 cells a cycle each and plane 3 about 8.0, because pinned primaries give plane 3 three of every port's fifteen destinations and the others four. In the pinned run 22.5% of the sampled reservation answers are denies, at every egress, and the senders wait for ingress credits in 13.2% of port cycles. The adaptive run behaves the same (17.6% denies, 12.3% of port cycles waiting), because a domain of uniform traffic carries a fifteenth of line rate, far below the planner's threshold, so every row keeps its primary plane alone. In the staggered run no two ports send to one egress at once, and only 0.4% of the answers are denies and the senders wait in 5.5% of port cycles.

All-to-all with one plane disabled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plane is disabled 22 cycles after its enable is cleared, before any write is sent. The four runs give the same figures whichever plane is disabled. The three planes left carry 11.77 to 11.86 cells a cycle each, where 95% of line rate needs 12.8. Their inputs carry a cell in 77% of cycles and are idle with a request in 19%, and their outputs are idle while requested in 20% to 22%. A request has waited 63 cycles or more, long enough for the plane's aging claim, in 67% to 79% of cycles, with waits of up to 107 cycles. With random destinations the TLPs of several inputs meet on one output, and a connection holds its input and output for the 9 cells of a TLP, so the planes lose cycles that the ingress cannot make up. Every ingress keeps about 6.3 non-empty ready FIFOs over the three planes and holds 313 of its 320 posted VC0 data credits, so the senders wait for ingress credits in 48% of port cycles. A third of the sampled reservation answers are denies. The egress side is not the limit, because the output queues never lack room and the link partners never lack credits.

A shortened run with a probe of every plane input (plane 3 disabled, 1,500 cycles of warm-up and 4,000 measured, sampled one cycle in four, 87.09% delivered) split the cycles of the inputs of planes 0 to 2 as below, beside the same traffic sent as a fixed rotation in which every port sends to the other ports in the same order. The probe is not kept in the repository.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - State of a plane input
     - Random
     - Rotation
   * - Carrying a cell
     - 73.6%
     - 81.1%
   * - Holding a granted TLP while its output finishes another
     - 8.5%
     - 8.7%
   * - Requesting only outputs that are busy with more than five cells left or already matched
     - 8.1%
     - 4.4% (every unmatched case)
   * - Requesting, an eligible pair not yet matched
     - 2.1%
     - (in the row above)
   * - Connected, no cell from the ingress reader
     - 4.9%
     - 5.8%
   * - Nothing ready for this plane
     - 2.9%
     - 0%

A plane port then carries 0.72 to 0.74 cells a cycle of random traffic against the 0.84 that 95% needs, and 0.81 of the rotation. The three planes carry 11.59 to 11.87 cells a cycle, so the primaries are balanced. In the same shortened runs, adaptive mode gave 86.9% and 87.5% (no domain reaches the planner's threshold), every bucket on two planes 88.0%, a shared reorder pool of 1,024 cells 87.3% with almost no denies, 576 and 960 VC0 posted data credits 90.5% and 92.2%, and a plane look-ahead of 3 or 7 cells in place of 5 gave 79.2% and 88.0%. None reaches 95%.

Hot domain
~~~~~~~~~~

At the end of the profiler's first window the planner attaches planes 1, 2 and 3 to the hot bucket, 10, 20 and 30 cycles after the window's end, so the second window runs spread from its start. The first window counts about 65,000 bytes of the hot domain, what one plane carries for it, and the planner attaches a plane while a bucket's count divided by its planes is above ``TOLERANCE`` times the window over 2 (16,384 bytes at the reset value of 16), so one plane's worth gets three more. In the second window the backlog that the first window left at the hot ingress clears within about 500 to 770 cycles, and no reservation of the hot stream is denied after that.

A stream that starts late in a window counts fewer bytes in it. One that starts in about its last 1,000 cycles stays under the threshold for three planes and runs on fewer through the next window.

The adaptive run gives the same figures with seed 2, because the background shares no plane input or output with the hot domain.

In pinned mode the hot domain stays on its primary plane and reaches 37.8% to 39.1% of line rate in every window, about the 0.4 of line rate that one plane carries for one input. 1,277 of its 1,539 sampled answers are denies.

One-cell writes
~~~~~~~~~~~~~~~

The egress delivers 1.55 TLPs a cycle and the sequencing unit binds 1.57 over the TLPs after the first 1,000. Once the ingress buffer is full, the switch returns credits one at a time, so most beats carry one TLP. A plane reader fetches a granted TLP's descriptor from the bank of its tag's parity and its metadata from the bank of its push lane, one fetch a bank and cycle, and a lone TLP takes an even tag and push lane 0. In a probe of cycles 1,000 to 1,250 of the stream, 245 of 379 pushes were on lane 0, 223 of 496 descriptor fetches and 380 of 731 metadata fetches lost their bank, and no reservation was denied. The rate follows the lane-0 share (1 / 0.646 = 1.55). A sender that reads the credit limits only when it is blocked sends two TLPs a beat and reaches 1.90.

64-byte reads
~~~~~~~~~~~~~

In the run at e2f124a the switch delivered 162,065 TLPs in the 10,000-cycle window, with 1,862 still inside at its end, and the rest of the offered load waited at the senders for credits, which the latency does not count.

A run at 6048851 (p99 521, p50 93) with the same traffic and seed added a per-TLP probe to the testbench, which is not kept in the repository. It identifies every TLP at the unit ports by its source, destination, VC, class and sequence number, and times it at its first reservation request (``u_seq.o_resv_req``), its grant (``u_reseq.o_resv_rsp``), the plane grant of its (plane, ingress, egress) pair (``o_grant``, ``o_grant_dst``, matched to the pair's next first cell, because a pair starts its TLPs in grant order), its first cell into and out of the plane, its last cell out of the plane, and its first cell copied to the output queue (``u_reseq.o_tx_cell``). The scoreboard gives its first beat in and first beat out. That run printed the same p50 and p99 as its test. The table gives the mean cycles per stage of the 159,301 TLPs that entered after the warm-up and left within the window, grouped by their latency.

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

The plane lines are read at the plane boundary, so they do not tell a matcher loss from a gap left by the ingress reader. The report decodes the packed request, response and cell types with bit positions taken from ``rtl/ins_pkg.sv``, so a change to those types must be followed in ``dv/tb/stages.py``.

Running a measurement
---------------------

You run one measurement with its make target, as in:

.. code-block:: sh

   make build/perf/top/tb.test_perf/test_hot_domain_adaptive.ok

The log goes to ``build/perf/top/tb.test_perf/test_hot_domain_adaptive/sim.log``, and make prints the delivered fraction, latency and window lines at the end. The target passes when cocotb reports the test as passed, which for a test marked as an expected failure means that it missed its target. ``make perf`` runs every measurement in turn.

At 726b036, with up to three runs at a time on a shared machine, an all-to-all run took 12 to 18 minutes, a hot-domain run 4 to 8 and each one-cell write test about 1, its compile included. The read-latency run took 20 minutes at 6048851. Every run prints the delivered count or share of each slice or window as it goes.

