ins_mgmt
========

``ins_mgmt`` is the APB4 register block of the switch. It holds the run-time settings that it drives to the core on ``o_cfg``, the per-port statistics, the error log and the event registers behind ``o_irq``. The register map, with every offset, field, access type and reset value, is in the Registers section of the interface specification. This page covers what the map does not, which is timing, resets and the paths to and from the core.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Dir
     - Description
   * - ``i_clk``, ``i_rst_n``, ``i_mgmt_rst_n``
     - in
     - Clock, core reset and management reset, both resets synchronous and active low.
   * - ``i_psel`` .. ``o_pslverr``
     - 
     - APB4 slave with a 16-bit address and 32-bit data.
   * - ``o_irq``
     - out
     - Level interrupt, high while an enabled event is pending.
   * - ``o_event_msi``
     - out
     - One-cycle pulse to ``ins_cfg`` in the cycle after an enabled event bit goes from clear to set, for the upstream bridge's MSI.
   * - ``o_cfg``
     - out
     - Settings to the core (``mgmt_cfg_t``).
   * - ``i_plane_state``
     - in
     - State of each plane from ``ins_bal``, shown in ``PLANE_STATE``.
   * - ``i_plane_disabled_event``, ``i_disable_refused_event``
     - in
     - One-cycle event pulses from ``ins_bal``.
   * - ``i_notice_event``
     - in
     - One-cycle pulse per port when ``ins_cong`` terminates a peer notice.
   * - ``i_notice``
     - in
     - The consumed vendor-defined messages from ``ins_cfg``, as ``ins_cong`` sees them. Dword 3 of the last valid one is held, and is latched into ``PEER_LAST`` of a port when that port's ``i_notice_event`` pulses in the next cycle. Unconnected, it reads as zero.
   * - ``i_err_log``
     - in
     - Up to two error log entries a cycle from ``ins_cfg`` (one per lane), and the number of errors that ``ins_cfg`` could not hold.
   * - ``i_rx_stat``, ``i_tx_stat``
     - in
     - Per port and cycle, the TLPs, dwords and drops counted by ``ins_rx`` and ``ins_tx``.

Bus timing
----------

Every transfer completes in the second cycle of its access phase. ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb`` are sampled into flops in every cycle, and the decode runs from those flops. APB holds them from the setup phase to the end of the transfer, so the first access cycle decodes the values of the setup phase, and a transfer held through a management reset decodes those of the last reset cycle. The read data and ``o_pslverr`` are registered in the first access cycle, so a read returns the register as it was one cycle before ``o_pready``. A write, a write-1-to-clear and the pop of a read of ``ERRLOG_HDR3`` take effect at the clock edge that ends the transfer. A hardware set of an event bit in that same cycle wins over the clear.

Settings
--------

Every field of ``o_cfg`` except ``role``, ``upstream_port`` and ``tc_vc`` is driven from its register with no delay, so a write is seen by the core in the cycle after the transfer ends. The three core-domain fields are flops that are loaded in every cycle in which ``i_rst_n`` is low and hold their value otherwise. When the core leaves reset they keep what was programmed in its last reset cycle.

The upstream port is chosen while the core is in reset. It is the lowest-numbered port whose ``ROLE`` field is upstream, or port 0 when no port is. The active roles show that port as upstream, every other port programmed as upstream as downstream, the reserved encoding as downstream, and inter-switch ports unchanged. ``role`` entries for ports at or above ``NUM_PORTS`` read downstream.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Reset
     - Effect
   * - ``i_mgmt_rst_n`` alone
     - Every management-domain register, the statistics, the error log and ``o_irq`` return to their reset values. ``o_pready`` is low for as long as the reset is asserted, and a transfer that started before it waits and completes after release. The live settings on ``o_cfg`` take their reset values at once and the core keeps running. The active roles and TC map are not changed.
   * - ``i_rst_n`` alone
     - The active roles, upstream port, ``UPSTREAM.ERROR`` and TC map follow the programmed values while the reset is asserted. The bus keeps working and every other register keeps its value.

A transfer can start in the first cycle after either reset is released.

Error log and statistics
------------------------

The error log (``ins_mgmt_log``) is a 16-entry FIFO of 135-bit entries in flops (2,160 bits, below the 4 kbit from which a table goes into a RAM wrapper) in the management domain. It takes up to two entries a cycle, lane 0 first, so it needs two writes a cycle, which the one-write RAM wrapper does not give. An entry that finds the log full is counted in ``ERRLOG_OVERFLOW``, where a pop in the same cycle makes room first. The lost count from ``ins_cfg`` is added to ``ERRLOG_OVERFLOW`` in the same cycle, and either kind of loss sets ``LOG_OVERFLOW``. The overflow count saturates at 65,535.

The statistics are 112 counters of 32 bits, seven per port (``ins_mgmt_counter``), and a 32-bit ``PEER_LAST`` word per port. The seventh counter, ``PEER_NOTICES``, counts ``i_notice_event`` pulses and saturates like the drop counters. The two peer notice words of port p are read at 0x0100 + 8 × p and 0x0104 + 8 × p, through the same registered read path as the statistics blocks, whose words +0x0C and +0x1C stay undefined. ``i_rx_stat`` and ``i_tx_stat`` are registered first, and each counter adds into its low 16 bits and carries into its high 16 bits one cycle later, so that no 32-bit carry chain sits in one cycle. A read adds the pending carry after the counter is selected, so it always returns the exact count. A drop or peer-notice counter is marked full when its high half would wrap, and then reads 0xFFFFFFFF until it is cleared. ``STATS_CTRL.CLEAR`` clears all of them at once.

Verification
------------

The unit test is ``dv/units/mgmt/test_mgmt.py`` on the harness ``tb_mgmt.sv``, which flattens the unpacked ports. It drives the bus with cocotbext-apb's ``ApbMaster`` and checks against a register model typed from the register map. ``make test`` runs it on the simulator and on Verilator at 16 ports and 4 planes. Run with ``tools/cocotb_sim.sh``, the command ``make test`` uses, every test passed on both at seed 1. It also passed on both at 4 ports and 2 planes, run by hand with ``NUM_PORTS=4 NUM_PLANES=2`` in the environment and the matching ``-G`` arguments to ``tools/cocotb_sim.sh``; ``make test`` does not run that size. It also passed on the simulator from a random initial state of ``ins_mgmt`` (``RANDOM_INIT_MODULE=ins_mgmt``, seed 3), also run by hand.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``reset_values``
     - Reset value of every register and statistics word, and of every ``o_cfg`` field.
   * - ``undefined_addresses``
     - ``o_pslverr`` for 60 undefined, unaligned and out-of-range offsets, with no side effect, and exactly one wait state on reads, writes and errors.
   * - ``access_types``
     - 400 random writes with random strobes against the model, live settings on ``o_cfg``, latched fields unchanged, ``PLANE_STATE``.
   * - ``events_and_interrupt``
     - Event pulses, write-1-to-clear with strobes, ``EVENT_PENDING``, ``o_irq``, and a hardware set winning over a clear in the same cycle.
   * - ``error_log``
     - 300 random pushes, pops by ``ERRLOG_HDR3`` and by ``ERRLOG_CTRL``, overflow count and event, overflow clear, pop of an empty log.
   * - ``error_log_lanes``
     - 200 cycles of zero, one or two entries a cycle with random lost counts against reads and pops: order, count, overflow sum, and a drain in lane order.
   * - ``statistics``
     - 600 cycles of random counts on every port and random peer notices with their events one cycle later, clear, and wrapping and saturation from counters preloaded near their limits.
   * - ``c_header_offsets``
     - Offsets and field masks of ``sw/ins_regs.h`` against the register model.
   * - ``event_msi_requests``
     - One ``o_event_msi`` pulse per newly pending enabled event, none for a disabled or already pending event.
   * - ``management_reset_alone``
     - Reset in the middle of a transfer and of traffic, ``o_pready`` and ``o_irq`` low during it, settings restored, latched fields kept, the held transfer completing, exactly the TLPs presented after release counted, errors presented during reset not logged, and an access in the first cycle after release.
   * - ``core_reset_latches_roles``
     - Fifteen role and map patterns (none, one, several upstream ports, reserved codes, random) latched only by a core reset, with a read in the first cycle after it.
