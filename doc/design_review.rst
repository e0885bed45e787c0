Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported the faults they could show. A second review of the plan added five cases (R2-1 to R2-5), a review of the storage revision, which made the reorder buffer and output queue writers wait and gave the ingress buffer sixteen banks, added four more (DR-16 to DR-19), and a review of the storage budget revision added five (DR-20 to DR-24). Rows R3-1 and R3-2 are faults that tests and derivations found later in the design. Each row says on which design, at which size and on which simulator its tests were last run. Every measurement figure was taken with seed 1 at the commit that its row names. A ``make perf`` run has the make target ``build/perf/top/tb.test_perf/<test>.ok``, and the one-cell write runs have ``make TEST_SPLIT=top/sim/tb.test_traffic build/test/top/sim/tb.test_traffic/<test>.ok``. This table keeps each failing case, its severity, the fix, and the test or run that covers it. "Not yet" means the covering test does not exist in the suite, and the reason is given.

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
     - Each NP and CPL TLP is held in ``ins_tx`` behind the posted TLPs of its VC taken before it, and leaves only after that many have left. A completion with RO is exempt, and posted TLPs never wait. The tag is taken when the TLP's first cell is taken.
     - Unit: ``test_tx.write_burst_then_read``, ``ro_completion_passes``, ``np_starved_posted_flood`` and ``bank_waits_keep_release_order``, which pass on the simulator and on Verilator with the rebuilt output queue. Top: ``test_posted_credits_throttled`` under the ordering checker, which passes at full size on the simulator with the rebuilt output queue (``tb.test_traffic``, 10 of 10 at seed 1), and passed at 4 ports and 2 planes on Verilator before the rework.
   * - DR-2
     - Two plane readers of one port meet on one single-port bank, a cell is late on a connection with no gap handling, and the TLP is corrupted.
     - high
     - Every plane cell carries a valid bit. Each plane reader has a five-slot prefetch buffer and two read ports, which it drives from registers. A read that loses its bank waits in its slot and is presented again, and a younger read that wins fills its own slot.
     - Unit: ``test_ibuf.bank_conflicts`` passes on the simulator and on Verilator, with the unit model's checks of every cell. ``test_ibuf.reader_supply`` measures the supply per reader (see DR-17). Top: ``test_all_to_all_line_rate`` (``make perf``, commit 2db08a9) delivered 99.47% of the offered load and passes with the scoreboard's checks of every TLP.
   * - DR-3
     - NP credits held at zero while the host keeps writing: the posted frontier runs 2,048 past a read's barrier and a 12-bit compare says "not met" for ever.
     - high
     - A met pointer per NP and CPL stream walks the links stored in RAM, one step every three cycles per stream while it reads and two streams a cycle, and meets a TLP on arrival when its domain has no posted TLP waiting. Barriers are restamped at request with the granted posted count, and the egress latches "met".
     - Unit: ``test_seq.test_np_waits_for_posted`` and ``test_seq.test_met_pointer_walk`` pass on the simulator and on Verilator at 4 ports, and on Verilator at 16 ports and 4 planes. ``test_reseq.test_barrier_latched_far_behind`` and ``test_tx.np_starved_posted_flood`` pass on both simulators. Top: ``test_np_credits_zero_posted_flood`` (4,200 writes) passes, also on the simulator with the rebuilt sequencing unit.
   * - DR-4
     - A full output queue is refilled by small heads as it drains, so a 9-cell head never fits.
     - high
     - The release arbiter commits to one head per output queue round-robin and holds it until it fits. The room check is made for every source's offer in parallel with the arbiter.
     - Unit: ``test_reseq.test_large_tlp_not_starved`` passes on both simulators after the reorder buffer rebuild. Top: ``test_fan_in_mixed_sizes`` passes, and has not been run with the rebuilt reorder buffer.
   * - DR-5
     - RO writes released early stop counting toward the 64 outstanding, so a later sequence number aliases onto the frontier.
     - high
     - A request 64 or more past its stream's next-to-release number is denied.
     - Unit: ``test_reseq.test_ro_passes_stuck_write`` and ``test_ido_passes_stuck_write`` pass. ``test_seq.test_go_back`` exercises the go-back after a window deny and passes on both simulators. Top: ``test_adaptive_ro_window`` passes.
   * - DR-6
     - A lookup binds to a plane in the cycle before its enable clears, the plane is declared disabled, and the TLP enters a ready FIFO that is never granted.
     - medium
     - The drain condition also waits for binds still in the lookup pipeline and in ``ins_seq``.
     - Unit: ``test_bal.drain_every_offset``. Top: ``test_disable_every_offset``, in pinned mode, and ``test_corners.test_disable_plane_under_spread_hot_domain``, which disables each plane in turn under an adaptive hot domain with its reads held. All pass, the top-level tests at 4 ports and 2 planes on Verilator (``make test``) and at full size on the simulator.
   * - DR-7
     - INTx messages collapsed at the ingress reach the root out of order and leave the wire asserted.
     - medium
     - INTx messages travel to the upstream egress in their port's posted order and are collapsed there as they leave.
     - Unit: ``test_tx.intx_collapse_upstream``. Top: ``test_intx_collapse``. Both pass.
   * - DR-8
     - A core reset alone leaves the downstream controllers with old credit counts, so they over-send. A link flap with buffered TLPs overstates the space.
     - high
     - ``o_hot_reset`` is driven on every downstream port during core reset, and the credit state restarts at every fall of ``i_link_up`` (see R2-2).
     - Unit: ``test_rx.link_fall_and_rise``, passes. Top: ``test_resets.test_core_reset_alone`` (core reset with over 100 TLPs in flight, ``o_hot_reset`` on every downstream port in every reset cycle, the initial credit advertisement in the first cycle after release, and two TLPs presented in that cycle and answered), ``test_traffic.test_ingress_link_flap`` and ``test_traffic.test_egress_link_down``, which now drops the link in strict mode and fails a discarded TLP that still leaves. ``test_corners.test_egress_link_down_in_reorder_buffer`` and ``test_egress_link_down_adaptive`` drop an egress link while writes and reads of several sources on several planes wait for it. All pass at 4 ports and 2 planes on Verilator and at full size on the simulator, on the design before the fixes of R2-4 and R2-5.
   * - DR-9
     - A source floor full of blocked reads, and 1-cell writes from other sources take every freed shared cell, so a 9-cell write is denied for ever.
     - high
     - The first request denied for shared space in a (VC, class) becomes its claimant, and no other request takes the space it needs until it is granted. Every source denied shared space joins a waiting set of its (VC, class), and claimants are appointed from it round robin. The claimant is served ahead of the two shared-pool picks and outside them, and is granted only for exactly the TLP it was denied. With these rules, and the dynamic threshold of DR-20, the wait for a reservation is bounded as the design specification gives it (Exit bound).
     - Unit: ``test_reseq.test_claimant_keeps_large_write_moving`` passes on both simulators after the reorder buffer rebuild. ``test_reseq_resv.test_large_write_wait_bounded`` (source 0's floor full of held reads, 40 nine-cell writes from it against fifteen sources of 1-cell writes) granted every large write, with a worst wait of 561 cycles against the bound of 7,290 computed from the same run (T_rel 416, T_try 11), on both simulators at seed 1. It was not run on the design before the round-robin claimant, so it is not shown to catch the old fault. Top: ``test_shared_pool_claimant`` passes, and has not been run with the rebuilt reorder buffer.
   * - DR-10
     - A TLP with no end marker writes cells into the ingress buffer beyond its credits.
     - medium
     - ``ins_rx`` writes at most 9 cells and no more than the credits cover, and treats the TLP as malformed.
     - Unit: ``test_rx.cut_and_missing_end``. Top: ``test_malformed``. Both pass.
   * - DR-11
     - With primaries ``(ingress + h) mod 3`` one plane port carries 6 of 15 flows when a plane is disabled, more than its capacity.
     - high
     - ``h = (egress - ingress - 1) mod NUM_PORTS`` and primary ``enabled[h mod n]``, which splits every port's flows 5/5/5.
     - Top: ``test_all_to_all_plane0_disabled`` to ``plane3_disabled`` (``make perf``, commit 2db08a9) delivered 87.42%, 87.54%, 87.48% and 87.33% against 95%, expected failures listed as known issues. The three remaining planes carry 11.77 to 11.86 cells a cycle each, against 12.8, because a plane port carries about 0.74 cells a cycle of random 9-cell TLPs where 0.84 is needed (performance report, All-to-all with one plane disabled). The primaries are balanced.
   * - DR-12
     - One lookup and one release per cycle cannot carry 64-byte reads at 1.0 to 1.3 TLPs a cycle per port.
     - high
     - Two TLPs a cycle at every stage: ``ins_seq`` makes two requests and two binds a cycle and one stream reaches one request a cycle, the reorder buffer releases two TLPs a cycle, and the plane matcher can start a TLP on an input every cycle. A list of the reorder buffer takes the successor of a released TLP straight from its link (chained commit), so one list releases a TLP every second cycle. An output that holds two granted TLPs takes the younger first when only its input waits for it, which raises a plane's small-TLP rate from 4.58 to 4.90 grants a cycle in ``test_plane.small_tlp_throughput``.
     - Unit: ``test_plane.one_cell_tlps`` and ``test_plane.small_tlp_throughput`` (4.90 grants a cycle against the 5.3 that the 64-byte read run needs) pass. ``test_seq.test_two_a_cycle`` binds 2.00 one-cell writes a cycle to four egresses over 600 cycles, and ``test_seq.test_sequence_wrap`` sends one request a cycle for one stream on its two parity lists (4,396 TLPs in 4,400 cycles). ``test_reseq_order.test_one_list_rate`` and ``test_four_plane_rate`` release one stream at 0.50 TLPs a cycle from one list and 1.00 over four planes. ``test_reseq.test_latency_and_rate`` drains 1-cell TLPs from a full reorder buffer at 1.83 a cycle. Top: ``test_traffic.test_two_tlps_per_cycle`` and ``test_two_tlps_per_cycle_ingress`` (full size, one port's one-cell writes to four destinations from a sender that reads its credits every cycle, counted over the writes after the first 1,000 of 4,000) measured 1.55 TLPs a cycle at the egress and 1.57 bound at the sequencing unit at commit e2f124a, against 2. Both are expected failures, held by the descriptor and metadata fetch banks of the plane readers (performance report, One-cell writes). ``test_read_latency_p99`` (``make perf``, commit e2f124a) measured p99 425 cycles (p50 81) against 160, an expected failure.
   * - DR-13
     - A background that also targets the hot egress oversubscribes it, so the hot domain cannot reach 90%.
     - high
     - The measurement profile sends background to every egress except the hot one.
     - Top: ``test_hot_domain_adaptive`` (``make perf``, commit e2f124a) uses the stated profile and counts the windows from a restart of the profiler's window count. It reached 37.8%, 98.4%, 100.2%, 100.0%, 100.0% and 99.8% of line rate in its six windows and passes against 90% from the second. It needs the planner's ``TOLERANCE`` reset value of 16, at which the one plane's worth of hot bytes that the first window counts gets three more planes. ``test_hot_domain_pinned`` gave 37.8% to 39.1% in every window.
   * - DR-14
     - Four free cells in two banks, four cells to write in one cycle: two are lost.
     - high
     - The ingress buffer writes to the banks with the most free cells and its accounting holds back a proven margin of 206 cells. The reorder buffer and the output queue have writers that wait for a bank, with no margin: cells wait in a skid FIFO per plane output or in the output queue's write skid until a bank with a free cell is free, and the floors and the shared pool add up to the 512 cells.
     - Unit: ``test_ibuf.near_full`` and ``near_full_few_banks`` (fewest free cells 260, every write found a bank) with the assertions ``a_margin_held`` and ``a_write_finds_bank``, ``test_reseq.test_writers_wait_near_full``, ``test_near_full_banks`` and ``test_paused_plane_connection`` with ``a_reserved_cells_fit``, ``a_one_write_proceeds`` and ``a_skid_head_wait_bounded``, and ``test_cellbuf_wait`` (four tests). All pass on the simulator and on Verilator. The two near-full reorder buffer tests park 508 cells so that the floors fill one half of the banks and the other cells the other half. ``test_writers_wait_near_full`` then saw writes wait for 351 plane-cycles and reads lose their bank 90 times, and ``test_reseq.test_reads_meet_writes_on_bank`` saw 637 write waits and 134 lost reads, with 4 free cells at the fewest, at seed 1. The testbench keeps its own map of held cells and fails a cell written while held or freed while not held. Bounded proof of the cell buffer placement (``dv/units/cellbuf/cellbuf.sby``, depth 16 at 4 banks of 4 cells, with packed placement and with lane-fixed banks), passes. ``test_cellbuf.near_full`` and ``bank_imbalance`` have no reported run since the lane option was added.
   * - DR-15
     - A planner step needs about 2.8 ns, more than one cycle.
     - low
     - A step is about ten pipelined cycles, and the hot bucket has its planes within about 40 cycles.
     - Unit: ``test_bal.hot_row_timing``: the hot row has all its planes 33 cycles after the window ends. Passes.
   * - R2-1
     - A read that is not at its stream's head while the posted frontier runs 3,000 past its barrier reads "not met" in 12 bits when it becomes the head, and hangs.
     - high
     - The egress keeps a barrier checkpoint per source and VC that latches every arrived NP and CPL barrier before the frontier can run half the sequence space past it (found again by the ordering model, which also showed the checkpoint must close when nothing is outstanding). ``ins_tx`` latches its posted counts with an in-order walk pointer.
     - Unit: ``test_reseq.test_barrier_latched_far_behind`` (frontier 3,100 past) and ``test_barrier_of_read_held_on_plane``, which pass on both simulators after the reorder buffer rebuild, and ``test_tx.np_starved_posted_flood``, which passes with the rebuilt output queue. Model: ``wrap`` size of the ordering model, passes.
   * - R2-2
     - DL_Up rises after InitFC, so credits restarted at that edge are too late, and a free count of zero would be advertised as infinite.
     - high
     - The credit state restarts when the link falls, ``o_fc_hold`` holds off flow-control initialization until every type has its minimum free, and the advertised values stay constant until DL_Up.
     - Unit: ``test_rx.link_fall_and_rise`` checks the hold, the minimum free and the frozen advertisement. Top: ``test_ingress_link_flap``. Both pass, the top-level test at 4 ports and 2 planes on Verilator and at full size on the simulator.
   * - R2-3
     - Two saturating streams on one plane keep an input and an output from ever being free together, so a TLP between them waits for ever.
     - high
     - A request that waits 63 cycles becomes aged, and aged pairs take claims on their input and output in frames, as described in DR-18. The bound is stated in the design specification (Plane wait bound).
     - Unit: ``test_plane.review_starvation_case``: the TLP waits at most 74 cycles against a bound of 89. ``test_plane.credit_starvation_case`` repeats it with output 1 returning a credit every third cycle: at most 91 cycles against 125. Both pass on both simulators with the frame claims.
   * - R2-4
     - The switch's own PME_TO_Ack leaves through the local queue ahead of writes and PM_PME messages still queued for the upstream port.
     - high
     - Each downstream port's PME_TO_Ack is forwarded by ``ins_rx`` to the upstream port as an ordinary posted TLP, routed like a message to the root complex, so it travels through the ingress buffer, the sequencing unit and the planes behind that port's earlier posted TLPs. ``ins_cfg`` no longer gathers or sends one. The upstream ``ins_tx`` drops each forwarded PME_TO_Ack as it leaves its posted queue and marks its port. When every member of the round opened by the PME_Turn_Off has answered, or the last one that had not goes down, it sends one PME_TO_Ack from the upstream bridge through its local posted slot.
     - Unit: ``test_rx.routing_downstream`` and ``routing_upstream`` (forwarding of PME_TO_Ack), ``test_cfg_err.terminated_messages`` (a PME_TO_Ack in a local queue makes no output) and ``test_tx.pme_to_ack_gathered``, which pass on the simulator and on Verilator. Top: ``test_power.test_pme_to_ack_order`` (host posted credits at zero while every downstream port sends writes, a PM_PME and more writes, then PME_Turn_Off and one PME_TO_Ack from each port, and a second round with open credits) and ``test_pme_to_ack_link_down`` (one downstream link down before PME_Turn_Off). Both pass at 4 ports and 2 planes on Verilator. They have not been run at full size with the fix.
   * - R2-5
     - A downstream link goes down while its INTx wire is asserted, and no Deassert is ever sent upstream.
     - medium
     - When a downstream port's link falls, ``ins_rx`` makes a Deassert_INTx for each pin after its beat input, where the rule that ignores beats while the link is down does not reach them, and queues them behind the port's last received TLP (after a TLP cut by the fall). They carry the port's bridge ID, take the path of the port's other INTx messages, so they stay behind an Assert that still waits in the ingress buffer, and are charged to the posted header credits at the fall. None are made for a fall during the core reset. The upstream ``ins_tx`` updates the source port's wire with every Deassert and sends one only when the collapsed wire falls.
     - Unit: ``test_rx.link_down_deasserts``, ``test_rx.upstream_link_down``, ``test_tx.intx_deassert_without_change`` and ``test_tx.intx_link_down_deasserts``, which pass on the simulator and on Verilator. Top: ``test_power.test_intx_link_down`` (the Assert delivered before the fall), ``test_intx_link_down_assert_buffered`` (the Assert held in the ingress buffer behind writes that zero host credits stop) and ``test_intx_link_down_shared_wire`` (two ports on one host pin, one link falls, the pin stays asserted and no Deassert is sent). All three pass at 4 ports and 2 planes on Verilator. They have not been run at full size with the fix.
   * - DR-16
     - A reorder-buffer skid FIFO that deasserts ready while the plane and the ingress reader keep delivering overflows, and a pair matched ahead takes the output before the paused TLP's last cell has crossed, so two TLPs interleave on one output.
     - high
     - Every plane output has ``PLANE_CREDITS`` (5) credits, one per skid FIFO entry. A cell that arrives at an empty skid FIFO is offered to the cell buffer in its arrival cycle, and its credit is returned in the next cycle, so the round trip is 4 cycles with free banks. ``o_cell_ready`` of an input is high only while its output holds a credit, so a paused connection keeps its cells in the ingress buffer. A connection leaves both grant queues only with its last cell taken, so a pair matched ahead takes over only then. The cell latency through the plane stays two cycles.
     - Unit: ``test_plane.credit_pause`` (credits returned at random on every output, back-to-back 1- and 9-cell TLPs, half the outputs without credits for 400 cycles, with a scoreboard that fails any cut, interleaved, lost or duplicated TLP, a ready without a credit and a skid FIFO past its size), ``test_plane.saturated_throughput`` (credits returned at random on every output), ``test_reseq.test_paused_plane_connection`` (credits held back 300 cycles on one plane, then returned late on two planes) with ``a_skid_never_overflows``, and ``test_ibuf.credit_pause`` (cell ready low for 20 to 200 cycles at random). All pass on both simulators with five credits. ``test_reseq.test_reads_meet_writes_on_bank`` shows plane connections pausing for 165 plane-cycles while writes wait for a bank. Formal: the claim hold check of ``dv/formal/plane/plane.sby`` runs with the credit gate in place. Top: the all-to-all runs of ``make perf`` at commit 2db08a9 ran with five credits (DR-2, DR-11).
   * - DR-17
     - With one plane disabled each plane reader must supply 0.84 cells a cycle. Writes and other readers take its bank in about 15% of cycles, and a reader that reads one cell a cycle never catches up, so the 95% target is out of reach.
     - high
     - Each reader issues up to two reads a cycle from registers into a five-slot prefetch buffer, so four writes, eight plane reads and the local read use at most 13 of the 16 banks a cycle.
     - Unit: ``test_ibuf.reader_supply`` (three planes at full rate, four writes every cycle, TLPs of one to nine cells) measured 0.877, 0.878 and 0.847 cells a cycle on the simulator and on Verilator at seed 1, against 0.84, and passes. Four prefetch slots gave 0.816 to 0.835. The test writes four cells every cycle, above the line rate of 2.53. Top (``make perf``, commit 2db08a9, expected failures): the all-to-all runs with plane 0, 1, 2 or 3 disabled delivered 87.42%, 87.54%, 87.48% and 87.33% against 95%. The reader supply is not their limit. A plane input is connected with no cell from its reader in about 5% of cycles, and most of the loss is at the plane, where a random 9-cell TLP holds its output while other inputs wait for it, so a plane port carries about 0.74 cells a cycle where 0.84 is needed (performance report, All-to-all with one plane disabled).
   * - DR-18
     - Two saturating streams whose TLP ends are out of phase keep an input and an output from being free together, so a third request waits forever.
     - high
     - A request waiting 63 cycles is aged. Aged pairs are served in frames: every aged pair joins when the previous frame has emptied, and members take claims one at a time while neither of their ports is claimed, so several claims are held at once. A claimed input and output are offered only to each other. The plane wait at the head of a ready FIFO is at most 63 + 2F + 2 with F = (2N - 1)D + 3N\ :sup:`2` and D = 2 x N x 9 x R + 3, which is 19,643 cycles at 16 ports with R = 1, against 74,559 with one claim per plane. An output may take its younger granted TLP first, but never while a claim is held, which leaves the bound unchanged (design specification, Plane wait bound).
     - Unit: ``test_plane.review_starvation_case`` (nine phase offsets, worst 74 cycles against 89) and ``test_plane.credit_starvation_case`` (worst 91 cycles against 125), both passing on the simulator and on Verilator at 16 ports, and at 4 ports when run by hand. Formal (``make formal``, ``dv/formal/plane/plane.sby``): the claim rules are proved for all depths at 4 ports, and the claim hold bound D is checked to depth 24 at 2 and 4 ports. The claim, hold and hold4 tasks pass with the output swap in the design. The frame and wait bounds, and the argument that the swap keeps them, are written only and no tool checks them. Top: the exit-bound checker of every test, which also times the UR and configuration completions that the switch generates and the gathered PME_TO_Ack.
   * - DR-19
     - A posted 9-cell TLP's last cell waits for a bank in the output queue while a completion released after it is written whole, so the completion is queued first with a posted count that leaves the write out, and the host reads stale data. Two posted TLPs can swap likewise.
     - high
     - Cells leave the output queue's write skid in arrival order, each only once it and every older cell are written. A TLP is queued when its last cell leaves the skid, and its posted tag comes from its first cell's arrival, so a TLP is eligible only when all its cells are written and keeps its release order.
     - Unit: ``test_tx.bank_waits_keep_release_order`` (600 TLPs of one domain, 9-cell posted writes and 1-cell completions, store writes held back at random and in bursts of 2 to 7 cycles) and ``test_tx.bank_waits_mixed_traffic``. Both pass on the simulator and on Verilator. The test was not run against a design with the fault, so it is not shown to catch it.
   * - DR-20
     - Egress 5 holds its non-posted credits at zero and six ports send it one-cell reads. Under a rule that keeps room only for each other class's largest TLP, the reads fill the floors and the pool, and a 9-cell write from a port whose floor is full of reads is denied for good.
     - high
     - The shared pool is granted under a dynamic threshold per (VC, class): n shared cells go to a (VC, class) that holds h only if h + n is at most the free shared cells left after the grant. Each (VC, class) has its own claimant, whose claim is filled as soon as the room covers it. The static class caps are gone.
     - Unit: ``test_reseq_resv.test_held_reads_leave_room_for_others``, ``test_lone_class_holds_half_the_pool``, ``test_threshold_rules``, ``test_claimants_among_small_requests`` and ``test_large_write_wait_bounded``, on the simulator and on Verilator. ``test_six_pools_keep_a_seventh_free`` checks the rule's own bound of the ceiling of S / 64 (4) free cells and saw 34 at seed 1, and ``test_six_pools_filled_in_turn`` reaches exactly 4, below the architecture's S / 7 (R3-1). Formal: ``dv/formal/resv/resv.sby`` checks that the pool is never overcommitted by a bounded check of depth 8 at 4 ports, short of one TLP's passage from grant to release. Top: ``test_np_held_reads_from_many_ports_posted_flood``. ``test_hot_domain_adaptive`` (``make perf``, commit e2f124a) reached 98.4% of line rate in its second window and 99.8% to 100.2% after it, and passes against 90% from the second window.
   * - DR-21
     - Thirty-two broadcast messages from the root take 480 copies, each with its own queue link, sequence number and reservation, beyond a tag space sized by header credits alone.
     - high
     - The ingress tag space is 384. A TLP takes a tag only when it is enqueued, and the tags cover every header credit of the port (242), the four Deassert_INTx messages of a link fall, the copies of the eight broadcasts that the broadcast slots hold (112) and the tags freed but not yet reusable (10), which is 368. A broadcast waits at the head of the pending queue only for a broadcast slot, never for a tag.
     - Unit: ``test_ibuf.broadcast_burst`` (72 broadcasts, one per posted header credit of both VCs) and ``test_ibuf.tags_near_full``, with the assertion ``a_tag_for_head``. Top: ``test_traffic.test_broadcast_every_posted_credit``.
   * - DR-22
     - Releasing a head and its successor in one cycle needs a second level of head fields in flops for every list.
     - high
     - Two releases a cycle come from different lists, and a list releases its next TLP in the cycle after its head, straight from the slot-table word that the head's release read (a chain). A chain checks sequence order and the barrier at release, so a read whose barrier was met after its arrival also chains, and no lane is held back for a chain.
     - Unit: ``test_reseq_order.test_one_list_rate`` (1.00 TLP a cycle from one list) and ``test_four_plane_rate`` (1.00), and ``test_chained_read_barrier_met_late``. ``test_four_lists_two_a_cycle`` measured 1.88 TLPs a cycle against 2, an expected failure. Top: ``test_two_tlps_per_cycle`` (full size, commit e2f124a) measured 1.55 TLPs a cycle against 2, an expected failure whose limit is the plane readers' fetch banks (DR-12). ``test_traffic.test_one_egress_one_tlp_per_cycle`` (pinned, one stream to one egress) measured 0.50 against 1 at 4 ports and at full size, an expected failure, with the limit ahead of the reorder buffer.
   * - DR-23
     - ``o_hot_reset`` went to downstream-role ports only, so a peer switch on an inter-switch port keeps its credit counts across a core reset and over-sends.
     - high
     - ``i_rst_n`` is registered and fanned out through a registered tree of equal depth to every unit, and ``o_hot_reset`` is high on every downstream and inter-switch port while the pin is low and until the tree releases, four cycles after it rises.
     - Top: ``test_resets.test_core_reset_inter_switch_peer`` and ``test_release_every_role``, which checks ``o_hot_reset``, ``o_tx_valid`` and beats edge by edge around the release on every port role.
   * - DR-24
     - A one-cell RO write completes while its descriptor write waits a cycle for its bank, and the release on arrival reads the old word.
     - medium
     - The reorder buffer keeps one slot table of TLPs in eight banks, one per cell bank, indexed by a TLP's last cell, so descriptors written in one cycle never meet. Links wait in a short queue per plane, every bank write is staged for one cycle, and a read takes a waiting link or a staged write forward. The ingress buffer's ready-list link writes are held a cycle and a read in that cycle takes the held word. The reorder buffer's list tails are one table banked by plane, and a tail written in the cycle of its read is taken from a register. The output queue writes a TLP's cell list whole with its last cell, parks a second list for a bank one cycle, which always lands before the list is read, and holds a third in its write skid. The sequencing unit's tag tables are banked by tag parity, each enqueue writes only on its own tag's bank, and a link that can't be written waits in a slot of its stream, which its readers compare with (R3-2).
     - Unit: ``test_reseq_order.test_slot_table_waits``, ``test_tail_table_back_to_back`` and ``test_tail_table_near_full``, ``test_ibuf.held_link_reads``, ``test_tx.cell_lists_meet_on_a_bank`` and ``cell_lists_near_full``, ``test_seq.test_link_bank_waits`` and ``test_tags_near_full``, and ``test_seq_table``, on the simulator and on Verilator.
   * - R3-1
     - Six (VC, class) pairs fill the shared pool one after another with one-cell TLPs. Each grant leaves at least the holder's own count free, so the holdings halve (128, 64, 32, 16, 8, 4) and only 4 cells stay free, not the S / 7 (36) that the architecture states for all six pools holding.
     - medium
     - None in this revision. The rule still never overcommits the pool, and a claimant's claim is filled as others return cells, but a 9-cell TLP of any pair waits for returns. The unit document derives the bound.
     - Unit: ``test_reseq_resv.test_six_pools_filled_in_turn`` (exactly 4 free) and ``test_six_pools_keep_a_seventh_free`` (at least 4), on the simulator and on Verilator.
   * - R3-2
     - Two enqueues a cycle to streams whose tails share a tag parity, repeated, make link writes at the tails meet on one bank of a table banked by tag parity, and a wait queue grows up to the number of such tails (192 at full size) and loses a link when full.
     - high
     - Each enqueue writes a link table only on its own tag's bank. Of the stream's held link and its new link it writes the one on that bank and holds the other in a slot of the stream, which always lies on the other bank, so at most one link waits a slot. Readers compare their address with their own stream's slot, and a held link is dropped a cycle after its TLP is granted.
     - Unit: ``test_seq.test_link_bank_waits`` (12,000 cycles of same-bank pairs, every slot held at 4 ports) and ``test_seq_table``, on the simulator and on Verilator, with the assertion ``a_held_not_overwritten``.
