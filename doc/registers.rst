Register map
============

The management controller reaches the switch through one APB4 slave port with a 16-bit byte address and 32-bit data. Every register is 32 bits wide and sits at a dword-aligned offset. The C header ``sw/ins_regs.h`` gives the same offsets, field masks and shifts under the names used here, with the prefix ``INS_``.

Bus protocol
------------

Every transfer takes exactly one wait state. ``o_pready`` is low in the first cycle of the access phase and high in the second, and read data and ``o_pslverr`` are valid in that second cycle. A write takes effect at the end of the cycle in which ``o_pready`` is high, and so does the side effect of a read that pops the error log.

``o_pslverr`` is asserted, and nothing is written or popped, for an offset that no register in the table below occupies, for an offset with bits 1:0 not zero, and for a statistics block of a port at or above ``NUM_PORTS``. Writes to read-only registers are ignored without an error.

``i_pstrb`` is honoured on every writable register. A byte lane whose strobe is low leaves its bits unchanged, and a write-1-to-clear or command bit in such a lane has no effect.

While ``i_mgmt_rst_n`` is low, ``o_pready`` is low and a transfer in progress waits. It completes normally once the reset is released, and a transfer can start in the first cycle after release.

Access types
------------

=========== ==================================================================================
Access      Behaviour
=========== ==================================================================================
RW          Read and write. Bits outside the defined fields read 0 and ignore writes.
RO          Read only.
W1C         Read, and write 1 to clear. A hardware set in the same cycle as the clear wins.
WO          Write only, reads 0. Writing 1 starts the action, writing 0 does nothing.
=========== ==================================================================================

Reset domains
-------------

Registers in the management domain are reset by ``i_mgmt_rst_n`` alone and keep their values through a core reset. The active port roles and TC-to-VC map are in the core domain. While ``i_rst_n`` is low they follow ``ROLE`` and ``TC_VC`` in every cycle, and when the core leaves reset they keep the values of its last reset cycle until the next core reset. A management reset therefore never changes them, and a write to ``ROLE`` or ``TC_VC`` takes effect at the next core reset.

Reset values make the switch run in pinned mode on all planes, with port 0 upstream, every other port downstream and every traffic class on VC0. The reset values of the core-domain registers in the table are those seen after a core reset with ``ROLE`` and ``TC_VC`` at their own reset values. Reset values that depend on the parameters are given for 16 ports and 4 planes, and the field lengths shrink with ``NUM_PORTS`` and ``NUM_PLANES``.

Register summary
----------------

====== ========================== ====== ============ ======
Offset Name                       Access Reset        Domain
====== ========================== ====== ============ ======
0x0000 ``ID``                     RO     0x494E5357   --
0x0004 ``VERSION``                RO     0x00010000   --
0x0008 ``CONFIG``                 RO     0x00020410   --
0x0010 ``ROLE``                   RW     0x00000001   mgmt
0x0014 ``ROLE_ACTIVE``            RO     0x00000001   core
0x0018 ``UPSTREAM``               RO     0x00000000   core
0x0020 ``TC_VC``                  RW     0x00000000   mgmt
0x0024 ``TC_VC_ACTIVE``           RO     0x00000000   core
0x0030 ``PLANE_ENABLE``           RW     0x0000000F   mgmt
0x0034 ``PLANE_STATE``            RO     0x00000000   core
0x0038 ``VC_POLICY``              RW     0x00000000   mgmt
0x0040 ``PROF_WINDOW``            RW     0x00000800   mgmt
0x0044 ``TOLERANCE``              RW     0x00000020   mgmt
0x0048 ``PAIR_LIMIT``             RW     0x00000040   mgmt
0x0050 ``CONG_THRESHOLD``         RW     0x00000100   mgmt
0x0054 ``CONG_HYSTERESIS``        RW     0x00000040   mgmt
0x0058 ``FLAG_THRESHOLD``         RW     0x00000004   mgmt
0x005C ``FLAG_HYSTERESIS``        RW     0x00000002   mgmt
0x0060 ``NOTICE_INTERVAL``        RW     0x00000400   mgmt
0x0064 ``NOTICE_GLOBAL_INTERVAL`` RW     0x00000040   mgmt
0x0068 ``NOTICE_VENDOR_ID``       RW     0x00000000   mgmt
0x006C ``VC_WEIGHT``              RW     0x00000011   mgmt
0x0080 ``EVENT_STATUS``           W1C    0x00000000   mgmt
0x0084 ``EVENT_ENABLE``           RW     0x00000000   mgmt
0x0088 ``EVENT_PENDING``          RO     0x00000000   mgmt
0x00A0 ``ERRLOG_COUNT``           RO     0x00000000   mgmt
0x00A4 ``ERRLOG_OVERFLOW``        RO     0x00000000   mgmt
0x00A8 ``ERRLOG_CTRL``            WO     0x00000000   mgmt
0x00B0 ``ERRLOG_INFO``            RO     0x00000000   mgmt
0x00B4 ``ERRLOG_HDR0``            RO     0x00000000   mgmt
0x00B8 ``ERRLOG_HDR1``            RO     0x00000000   mgmt
0x00BC ``ERRLOG_HDR2``            RO     0x00000000   mgmt
0x00C0 ``ERRLOG_HDR3``            RO     0x00000000   mgmt
0x00E0 ``STATS_CTRL``             WO     0x00000000   mgmt
0x1000 ``STATS`` block of port 0  RO     0x00000000   mgmt
====== ========================== ====== ============ ======

``PLANE_STATE`` shows the balancer's live plane states and reads 0 while every plane is active.

Identification
--------------

``ID`` holds the ASCII characters ``INSW``. ``VERSION`` holds the register map version, major in bits 31:16 and minor in bits 15:0.

====== ============== ===== ===========================================
Bits   Field          Reset Description
====== ============== ===== ===========================================
4:0    ``PORTS``      16    ``CONFIG``: the ``NUM_PORTS`` parameter
10:8   ``PLANES``     4     ``CONFIG``: the ``NUM_PLANES`` parameter
17:16  ``VCS``        2     ``CONFIG``: virtual channels per port
====== ============== ===== ===========================================

Port roles
----------

``ROLE`` and ``ROLE_ACTIVE`` hold a 2-bit role per port, port p in bits 2p+1:2p. The encodings are 0 for downstream, 1 for upstream and 2 for inter-switch. The encoding 3 is reserved and becomes downstream when it is latched.

Exactly one port should be programmed as upstream. When the core leaves reset, the lowest-numbered port programmed as upstream becomes the upstream port, or port 0 if none is. ``ROLE_ACTIVE`` shows the roles in use, in which the chosen port is upstream and every other port programmed as upstream is downstream. ``UPSTREAM.ERROR`` is set when the number of ports programmed as upstream was not one.

====== ============== ===== ==================================================
Bits   Field          Reset Description
====== ============== ===== ==================================================
3:0    ``PORT``       0     ``UPSTREAM``: the active upstream port
8      ``ERROR``      0     ``UPSTREAM``: not exactly one upstream port was programmed
====== ============== ===== ==================================================

Traffic class map
-----------------

Bit t of ``TC_VC`` and ``TC_VC_ACTIVE`` is the VC of traffic class t, for t from 0 to 7. The map is latched at core reset like the roles.

Planes and policy
-----------------

Bit k of ``PLANE_ENABLE`` enables plane k. Clearing it starts the plane's drain, and setting it returns the plane to service at once. A request that would leave no plane enabled is refused by the balancer and raises ``DISABLE_REFUSED``, and the register keeps the value written.

``PLANE_STATE`` holds a 2-bit state per plane, plane k in bits 2k+1:2k: 0 active, 1 draining, 2 disabled.

Bit v of ``VC_POLICY`` selects the policy of VC v: 0 pinned, 1 adaptive.

Balancer and congestion settings
--------------------------------

Each of these registers holds one field in its low bits. The units are those of the unit that uses the setting.

============================ ====== ======= =====================================================
Register                     Bits   Reset   Description
============================ ====== ======= =====================================================
``PROF_WINDOW``              15:0   2048    Profiler window in cycles
``TOLERANCE``                7:0    32      Share threshold above which the planner attaches a plane
``PAIR_LIMIT``               7:0    64      Most pairs the planner writes in one window
``CONG_THRESHOLD``           9:0    256     Queue depth per egress and VC that starts notices, in cells
``CONG_HYSTERESIS``          9:0    64      Depth below the threshold at which notices stop, in cells
``FLAG_THRESHOLD``           4:0    4       Waiting inputs at which a plane is flagged congested
``FLAG_HYSTERESIS``          4:0    2       Waiting inputs below the threshold at which the flag clears
``NOTICE_INTERVAL``          15:0   1024    Least cycles between notices to one requester
``NOTICE_GLOBAL_INTERVAL``   15:0   64      Least cycles between any two notices
``NOTICE_VENDOR_ID``         15:0   0       Vendor ID sent in and matched on congestion notices
``VC_WEIGHT``                3:0    1       Weight of VC0 in the output arbiter
``VC_WEIGHT``                7:4    1       Weight of VC1 in the output arbiter
============================ ====== ======= =====================================================

The vendor ID resets to 0, so you must program the product's own vendor ID before you enable adaptive policy or rely on notices.

Events and interrupt
--------------------

``EVENT_STATUS``, ``EVENT_ENABLE`` and ``EVENT_PENDING`` share one layout. ``EVENT_PENDING`` is ``EVENT_STATUS`` AND ``EVENT_ENABLE``. ``o_irq`` is registered and goes high in the cycle after a bit of ``EVENT_PENDING`` becomes set. It stays high until every pending bit is cleared or disabled, and it is low while ``i_mgmt_rst_n`` is low.

The switch also sends an MSI through the upstream bridge when that bridge has MSI and Bus Master Enable set. One MSI is sent each time an event bit that is enabled in ``EVENT_ENABLE`` goes from clear to set, so an event that is already pending sends no second MSI until you clear it.

====== ===================== ================================================================
Bits   Field                 Set when
====== ===================== ================================================================
3:0    ``PLANE_DISABLED``    plane k has finished its drain and become disabled (bit k)
4      ``DISABLE_REFUSED``   a request to disable the last enabled plane was refused
5      ``ERROR_LOGGED``      an entry was written to the error log
6      ``LOG_OVERFLOW``      an error arrived while the error log was full and was not logged
31:16  ``PEER_NOTICE``       a congestion notice from a peer switch was terminated on port p (bit 16+p)
====== ===================== ================================================================

Error log
---------

The error log is a FIFO of 16 entries. Each entry holds the port on which the error was seen, its kind and the first four dwords of the TLP header. ``ERRLOG_INFO``, ``ERRLOG_HDR0`` to ``ERRLOG_HDR3`` show the oldest entry. To read an entry, read the info and header words and finish with ``ERRLOG_HDR3``. That read pops the entry. You can also pop the oldest entry by writing 1 to ``ERRLOG_CTRL.POP``. A pop of an empty log does nothing, and every word of an empty log reads 0.

An error that arrives while 16 entries are held is lost, increments ``ERRLOG_OVERFLOW`` and sets ``LOG_OVERFLOW``. The overflow count saturates at 65,535 and is cleared by ``ERRLOG_CTRL.CLEAR_OVERFLOW``.

====== ===================== ====== ===================================================================
Bits   Field                 Access Description
====== ===================== ====== ===================================================================
4:0    ``COUNT``             RO     ``ERRLOG_COUNT``: entries held, 0 to 16
15:0   ``COUNT``             RO     ``ERRLOG_OVERFLOW``: errors lost, saturating
0      ``POP``               WO     ``ERRLOG_CTRL``: pop the oldest entry
1      ``CLEAR_OVERFLOW``    WO     ``ERRLOG_CTRL``: clear ``ERRLOG_OVERFLOW``
0      ``VALID``             RO     ``ERRLOG_INFO``: the log holds an entry
11:8   ``PORT``              RO     ``ERRLOG_INFO``: port of the error
18:16  ``KIND``              RO     ``ERRLOG_INFO``: error kind, see below
31:0   ``DW``                RO     ``ERRLOG_HDRn``: header dword n as the base specification draws it
====== ===================== ====== ===================================================================

The kinds are 1 malformed TLP, 2 receiver overflow, 3 unsupported request, 4 unexpected completion and 5 poisoned TLP.

Statistics
----------

Each port has a block of eight words at 0x1000 + 0x20 × p. The TLP and dword counters are 32 bits and wrap, so you compute rates from the difference of two reads. The drop counters are 32 bits and saturate. A count reaches its counter two cycles after the core presents it. Writing 1 to ``STATS_CTRL.CLEAR`` (bit 0) clears every counter of every port, and counts presented in the cycle before the clear takes effect are lost. Nothing is counted while the core is in reset.

====== ============== ==============================================================
Offset Name           Counts
====== ============== ==============================================================
+0x00  ``RX_TLPS``    TLPs received on the port, wrapping
+0x04  ``RX_DWORDS``  dwords of those TLPs, header included, wrapping
+0x08  ``RX_DROPS``   TLPs dropped at the ingress (malformed or overflow), saturating
+0x10  ``TX_TLPS``    TLPs sent on the port, wrapping
+0x14  ``TX_DWORDS``  dwords of those TLPs, wrapping
+0x18  ``TX_DROPS``   TLPs discarded at the egress while its link was down, saturating
====== ============== ==============================================================

The words at +0x0C and +0x1C are not defined and answer with ``o_pslverr``.
