Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported the faults they could show. A second review of the plan added five cases (R2-1 to R2-5). This table keeps each failing case, its severity, the fix, and the test or run that covers it. "Not yet" means the covering test does not exist in the suite, and the reason is given.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - The output queue serves classes round-robin, so a completion leaves ahead of earlier writes of its VC and the host reads stale data.
     - high
     - Each NP and CPL TLP is held in ``ins_tx`` behind the posted TLPs of its VC queued before it. A completion with RO is exempt.
     - Unit: ``test_tx.write_burst_then_read``. Top: ``test_posted_credits_throttled``. Both pass.
   * - DR-2
     - Two plane readers of one port meet on one single-port bank, a cell is late on a connection with no gap handling, and the TLP is corrupted.
     - high
     - Every plane cell carries a valid bit and each plane reader has a prefetch FIFO, so a lost bank read costs a cycle, never a cell.
     - Unit: ``test_ibuf.bank_conflicts`` (every reader loses its bank on 42 to 49% of reads), passes. Top: ``test_all_to_all_line_rate`` (make perf), no conservation error.
   * - DR-3
     - NP credits held at zero while the host keeps writing: the posted frontier runs 2,048 past a read's barrier and a 12-bit compare says "not met" for ever.
     - high
     - A met pointer per NP and CPL stream latches barriers as they are met, barriers are restamped at reservation, and the egress latches "met".
     - Unit: ``test_reseq.test_barrier_latched_far_behind``, ``test_tx.np_starved_posted_flood``. Top: ``test_np_credits_zero_posted_flood`` (4,200 writes). All pass.
   * - DR-4
     - A full output queue is refilled by small heads as it drains, so a 9-cell head never fits.
     - high
     - The release arbiter commits to one head per output queue round-robin and holds it until it fits.
     - Unit: ``test_reseq.test_large_tlp_not_starved``. Top: ``test_fan_in_mixed_sizes``. Both pass.
   * - DR-5
     - RO writes released early stop counting toward the 64 outstanding, so a later sequence number aliases onto the frontier.
     - high
     - A request 64 or more past its stream's next-to-release number is denied.
     - Unit: ``test_reseq.test_ro_passes_stuck_write`` and ``test_ido_passes_stuck_write``. Top: ``test_adaptive_ro_window``. All pass.
   * - DR-6
     - A lookup binds to a plane in the cycle before its enable clears, the plane is declared disabled, and the TLP enters a ready FIFO that is never granted.
     - medium
     - The drain condition also waits for binds still in the lookup pipeline and in ``ins_seq``.
     - Unit: ``test_bal.drain_every_offset``. Top: ``test_disable_every_offset``, in pinned mode, not with the hot domain spread across the plane. Both pass.
   * - DR-7
     - INTx messages collapsed at the ingress reach the root out of order and leave the wire asserted.
     - medium
     - INTx messages travel to the upstream egress in their port's posted order and are collapsed there as they leave.
     - Unit: ``test_tx.intx_collapse_upstream``. Top: ``test_intx_collapse``. Both pass.
   * - DR-8
     - A core reset alone leaves the downstream controllers with old credit counts, so they over-send. A link flap with buffered TLPs overstates the space.
     - high
     - ``o_hot_reset`` is driven on every downstream port during core reset, and the credit state restarts at every fall of ``i_link_up`` (see R2-2).
     - Unit: ``test_rx.link_fall_and_rise``. Top: ``test_core_reset_mid_traffic``, ``test_ingress_link_flap``. All pass.
   * - DR-9
     - A source floor full of blocked reads, and 1-cell writes from other sources take every freed shared cell, so a 9-cell write is denied for ever.
     - high
     - The first request denied for shared space in a (VC, class) becomes its claimant, and no other request takes the space it needs until it is granted.
     - Unit: ``test_reseq.test_claimant_keeps_large_write_moving``. Top: ``test_shared_pool_claimant``. Both pass.
   * - DR-10
     - A TLP with no end marker writes cells into the ingress buffer beyond its credits.
     - medium
     - ``ins_rx`` writes at most 9 cells and no more than the credits cover, and treats the TLP as malformed.
     - Unit: ``test_rx.cut_and_missing_end``. Top: ``test_malformed``. Both pass.
   * - DR-11
     - With primaries ``(ingress + h) mod 3`` one plane port carries 6 of 15 flows when a plane is disabled, more than its capacity.
     - high
     - ``h = (egress - ingress - 1) mod NUM_PORTS`` and primary ``enabled[h mod n]``, which splits every port's flows 5/5/5.
     - Top: ``test_all_to_all_plane0_disabled`` (make perf) measured 68.6% against 95%, a listed known issue. The runs with planes 1 to 3 disabled were not run.
   * - DR-12
     - One lookup and one release per cycle cannot carry 64-byte reads at 1.0 to 1.3 TLPs a cycle per port.
     - high
     - Two TLPs a cycle at every stage, and the plane matcher can start a TLP on an input every cycle.
     - Unit: ``test_plane.one_cell_tlps``, passes. Top: ``test_two_tlps_per_cycle`` measured 1.74 TLPs a cycle against 2, a listed known issue. ``test_read_latency_p99`` (make perf) was not run.
   * - DR-13
     - A background that also targets the hot egress oversubscribes it, so the hot domain cannot reach 90%.
     - high
     - The measurement profile sends background to every egress except the hot one.
     - Top: ``test_hot_domain_adaptive`` (make perf) uses the stated profile. It measured about 17% of line rate against 90%, a listed known issue.
   * - DR-14
     - Four free cells in two banks, four cells to write in one cycle: two are lost.
     - high
     - Writes go to the banks with the most free cells, and every buffer's accounting holds back a proven margin.
     - Unit: ``test_cellbuf.near_full`` and ``bank_imbalance``, ``test_ibuf.near_full``, ``test_reseq.test_near_full_banks``, all pass. Bounded proof of the cell buffer placement (``dv/units/cellbuf/cellbuf.sby``, depth 16 at 4 banks of 4 cells), passes.
   * - DR-15
     - A planner step needs about 2.8 ns, more than one cycle.
     - low
     - A step is about ten pipelined cycles, and the hot bucket has its planes within about 40 cycles.
     - Unit: ``test_bal.hot_row_timing``: the hot row has all its planes 33 cycles after the window ends. Passes.
   * - R2-1
     - A read that is not at its stream's head while the posted frontier runs 3,000 past its barrier reads "not met" in 12 bits when it becomes the head, and hangs.
     - high
     - The egress keeps a barrier checkpoint per source and VC that latches every arrived NP and CPL barrier before the frontier can run half the sequence space past it (found again by the ordering model, which also showed the checkpoint must close when nothing is outstanding). ``ins_tx`` latches its posted counts with an in-order walk pointer.
     - Unit: ``test_reseq.test_barrier_latched_far_behind`` (frontier 3,100 past) and ``test_barrier_of_read_held_on_plane``, ``test_tx.np_starved_posted_flood``. Model: ``wrap`` size of the ordering model. All pass.
   * - R2-2
     - DL_Up rises after InitFC, so credits restarted at that edge are too late, and a free count of zero would be advertised as infinite.
     - high
     - The credit state restarts when the link falls, ``o_fc_hold`` holds off flow-control initialization until every type has its minimum free, and the advertised values stay constant until DL_Up.
     - Unit: ``test_rx.link_fall_and_rise`` checks the hold, the minimum free and the frozen advertisement. Top: ``test_ingress_link_flap``. Both pass.
   * - R2-3
     - Two saturating streams on one plane keep an input and an output from ever being free together, so a TLP between them waits for ever.
     - high
     - A request that waits 63 cycles becomes aged, and one aged pair per plane at a time claims its input and output as each becomes free, chosen round-robin. The bound is stated in the plane specification.
     - Unit: ``test_plane.review_starvation_case``: the TLP waits at most 73 cycles against a bound of 89. Passes.
   * - R2-4
     - The switch's own PME_TO_Ack leaves through the local queue ahead of writes and PM_PME messages still queued for the upstream port.
     - high
     - Still open. The fix is specified but not built: each PME_TO_Ack is forwarded to the upstream port as an ordinary posted TLP in its port's order, and the upstream ``ins_tx`` sends only the last one of a round.
     - Not yet, because the fix is not built. Planned: a top-level test that holds the upstream posted credits while a downstream port sends writes, PM_PME and PME_TO_Ack, and checks that the acknowledgement leaves last.
   * - R2-5
     - A downstream link goes down while its INTx wire is asserted, and no Deassert is ever sent upstream.
     - medium
     - Still open. The fix is specified but not built: when a downstream link falls, a Deassert_INTx for each pin is queued behind that port's last received TLP, and the upstream ``ins_tx`` drops those that change nothing.
     - Not yet, because the fix is not built. Planned: a top-level test that asserts INTA on a port, drops its link, and checks that the collapsed wire is deasserted at the root.
