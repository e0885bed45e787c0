Interface specification
=======================

Insular-PCIeSW is a 16-port PCI Express transaction-layer switch. It connects to sixteen PCIe controllers at their transaction-layer interfaces, to a management controller over APB, and runs on one 400 MHz clock. This document describes what you see at its ports and registers. It is the reference for integration and for verification.

Parameters
----------

=============== ======= ==========================================================
Parameter       Default Meaning
=============== ======= ==========================================================
``NUM_PORTS``   16      Number of switch ports. 4 is the layout and proof size.
``NUM_PLANES``  4       Number of crossbar planes. 2 is the layout and proof size.
=============== ======= ==========================================================

Two virtual channels (VC0 and VC1) are supported on every port. The maximum payload supported is 256 bytes.

Ports
-----

Per-port signals are unpacked arrays indexed by port number. Credit signals have a second index, the VC. Every input is sampled and every output driven on the rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock for ports, planes and APB, 400 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Core reset, synchronous, active low.
   * - ``i_mgmt_rst_n``
     - in
     - 1
     - Management reset, synchronous, active low.
   * - ``i_rx_valid[p]``
     - in
     - 1
     - Receive beat valid.
   * - ``i_rx_data[p]``
     - in
     - 1024
     - Receive beat, two 512-bit segments, segment 0 in bits 511:0.
   * - ``i_rx_sop[p]``
     - in
     - 2
     - A TLP starts at segment s.
   * - ``i_rx_eop[p]``
     - in
     - 2
     - A TLP ends in segment s.
   * - ``i_rx_eop_dw[p]``
     - in
     - 2 x 4
     - Index of the last dword of the ending TLP within segment s.
   * - ``o_rx_fc_ph[p][v]``, ``o_rx_fc_nph``, ``o_rx_fc_cplh``
     - out
     - 8
     - Cumulative header credits allocated (posted, non-posted, completion).
   * - ``o_rx_fc_pd[p][v]``, ``o_rx_fc_npd``, ``o_rx_fc_cpld``
     - out
     - 12
     - Cumulative data credits allocated.
   * - ``o_fc_hold[p]``
     - out
     - 1
     - Flow-control initialization must wait (see Flow control).
   * - ``o_tx_valid[p]``
     - out
     - 1
     - Transmit beat valid. Low in every cycle in which ``i_link_up[p]`` is low, the cycle of its fall included.
   * - ``o_tx_data[p]``, ``o_tx_sop``, ``o_tx_eop``, ``o_tx_eop_dw``
     - out
     - as RX
     - Transmit beat, same format as the receive beat.
   * - ``i_tx_ready[p]``
     - in
     - 1
     - The controller takes the transmit beat in this cycle.
   * - ``i_tx_fc_ph_limit[p][v]`` and the other five types
     - in
     - 8 or 12
     - Credit limits advertised by the link partner (cumulative).
   * - ``i_tx_fc_ph_infinite[p]`` and the other five types
     - in
     - 2
     - The link partner advertised infinite credits for that type, one bit per VC.
   * - ``i_link_up[p]``
     - in
     - 1
     - DL_Up from the controller.
   * - ``i_link_speed[p]``, ``i_link_width[p]``
     - in
     - 4, 6
     - Current link speed and negotiated width, reported in Link Status.
   * - ``o_link_disable[p]``
     - out
     - 1
     - Link Disable from the bridge's Link Control register.
   * - ``o_hot_reset[p]``
     - out
     - 1
     - Hot reset request to the port's controller.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[15:0]``, ``i_pwdata[31:0]``, ``i_pstrb[3:0]``
     - in
     -
     - APB4 requester signals.
   * - ``o_prdata[31:0]``, ``o_pready``, ``o_pslverr``
     - out
     -
     - APB4 completer signals.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt to the management controller.

Beat format
-----------

A beat carries up to two TLPs. A TLP starts only at the start of a segment, and a segment carries bytes of at most one TLP. A TLP that starts in segment 1 continues in segment 0 of the next valid beat. Beats with ``valid`` low carry nothing and may appear anywhere, also in the middle of a TLP.

Dword n of a TLP that starts at segment s occupies bits ``[32n+31:32n]`` counted from the first bit of that segment, continuing into the following segments. Within a dword, the first byte on the wire is bits ``[31:24]``. Header dword 0 therefore reads as the base specification draws it, with Fmt in bits 31:29, Type in 28:24 and Length in 9:0. Payload bytes follow the same rule.

Example: a memory write with a 4-dword header and 8 bytes of payload starts in segment 1 of a beat. Bits 543:512 hold header dword 0, bits 639:608 hold dword 3, bits 671:640 the first payload dword and bits 703:672 the second. ``sop`` is ``2'b10``, ``eop`` is ``2'b10`` and ``eop_dw[1]`` is 5.

The receive side has no ready signal. The link partner is held back by credits alone, and every beat presented with ``valid`` high is taken.

Flow control
------------

Each port advertises cumulative credits per VC and type on ``o_rx_fc_*``, in the form the controller places in InitFC and UpdateFC DLLPs. Header counters wrap at 256 and data counters at 4096. The credits cover the port's share of the ingress buffer. The credits advertised after reset are the following, per VC and type. They add up to the 764 cells of the ingress buffer that its bank placement leaves for credits, and the receive unit's specification (Flow-control credits) derives them and gives the rules for restarting the counts, which apply exactly.

=== ==== ============== ============
VC  Type Header credits Data credits
=== ==== ============== ============
0   P    80             320
0   NP   64             16
0   CPL  64             184
1   P    16             256
1   NP   10             4
1   CPL  8              32
=== ==== ============== ============

After a core reset ``o_fc_hold`` is low, and the initial advertisement holds from edge e+5 (see Resets) whether or not the link is up. The credit state restarts when ``i_link_up`` falls. From then until every credit type has its minimum free, ``o_fc_hold`` is high and the controller must not start flow-control initialization. When ``o_fc_hold`` falls the advertised values stay constant until ``i_link_up`` rises, so the controller may sample them for InitFC at any point in between. On a downstream or inter-switch port, four posted header credits of the VC that TC 0 maps to are taken at the fall for the Deassert_INTx messages (see Link down on a downstream port), and ``o_fc_hold`` stays high for at least the three cycles after the fall. While ``o_fc_hold`` is high the credit outputs may change and must not be used. TLPs received before the link went down are still forwarded, and their credits are added as they are freed.

On the transmit side the switch applies the base specification's credit-limit test to the limits on ``i_tx_fc_*_limit``, per VC and type, and never sends a TLP that the test refuses. A TLP that the switch makes itself (a UR or configuration completion, a message, an MSI or a congestion notice) is tested against and charged to the VC that its own TC maps to through ``TC_VC``. A type marked infinite is not checked. The consumed counts clear when ``i_link_up`` rises.

Resets
------

``i_rst_n`` resets the switch core, which is everything except the management registers, statistics and error log. It is the PCIe conventional reset, and you should drive it from the fundamental reset and from the upstream controller's hot reset. ``i_rst_n`` and ``i_mgmt_rst_n`` are sampled as synchronous inputs, so drive them through a reset synchronizer on ``i_clk``. The core leaves reset 4 cycles after the pin rises (``RST_TREE_CYCLES`` in the package), because the reset reaches the units through a registered tree.

Let edge e be the first rising edge of ``i_clk`` that samples ``i_rst_n`` high after it was low. The core is held from the first edge that samples ``i_rst_n`` low through edge e+4. While it is held:

* ``o_tx_valid`` is low on every port, ``i_tx_ready`` is not looked at, and receive beats are ignored,
* nothing is counted in the statistics or in ``PEER_NOTICES``,
* ``o_hot_reset`` is high on every port whose active role is downstream or inter-switch, so that every link and its controller's flow-control state start again with the core,
* APB accesses still complete.

The table gives the port behaviour around the release.

=================== ================ ============== ================================== =================================
Edge                Receive beat     ``o_tx_valid`` ``o_hot_reset`` (downstream and    Credit outputs
                                                    inter-switch roles)
=================== ================ ============== ================================== =================================
``i_rst_n`` low     ignored          low            high                               not valid
e to e+4            ignored          low            high                               not valid
e+5                 taken            low            low                                initial advertisement
=================== ================ ============== ================================== =================================

A column gives the value that the edge samples. The credit outputs carry the initial advertisement in the cycle that ends at edge e+5, so a TLP that starts at e+5 finds its credits counted from that advertisement. Every unit is reset from the edge after the first one that samples ``i_rst_n`` low through edge e+4, so a reset of one cycle is enough.

The active port roles and TC-to-VC map take the values that ``ROLE`` and ``TC_VC`` hold at edge e+4, and keep them until the next core reset. They are loaded from ``ROLE`` and ``TC_VC`` at every edge from the second one that samples ``i_rst_n`` low through e+4, so the first two edges that sample ``i_rst_n`` low see ``o_hot_reset`` with the roles of the previous reset, and later edges with the new ones.

``i_mgmt_rst_n`` resets the management registers, statistics and error log alone, with no delay. While it is low, ``o_pready`` is low and no APB transfer completes. The core keeps running and takes the register defaults as they appear. Every run-time setting can change under traffic, so this is safe. The latched port roles and TC-to-VC map are not affected. An APB access may start in the first cycle after ``i_mgmt_rst_n`` rises.

Routing
-------

Each port contains a virtual PCI-to-PCI bridge with a Type 1 configuration header. The port with the upstream role holds the upstream bridge. Downstream bridge d is device d on the upstream bridge's secondary bus, where d is the port number. Memory windows have a granularity of 1 MB, and the prefetchable windows are 64-bit. No bridge has an I/O window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Outcome
   * - Memory request from the upstream port
     - Forwarded to the downstream port whose memory or prefetchable window contains the address, if the address lies in the upstream bridge's windows and the Memory Space Enables of the upstream bridge and of that port's bridge are set, else unsupported.
   * - Memory request from a downstream port
     - Forwarded to another downstream port whose window contains it, or upstream when the address lies outside the upstream bridge's windows. An address inside the upstream bridge's windows but in no downstream window, or in the requesting port's own window, is unsupported. The requesting bridge's Bus Master Enable must be set. A request forwarded upstream also needs the upstream bridge's Bus Master Enable, and one forwarded to another downstream port that bridge's Memory Space Enable.
   * - Completion, ID-routed message
     - A target bus outside the upstream bridge's secondary-to-subordinate range is forwarded to the upstream port (unsupported on the upstream port itself). Inside that range it is forwarded to the downstream port whose bus range contains it, else unsupported. A target that is one of the switch's own bridges is consumed.
   * - Type 0 configuration request on the upstream port
     - Consumed by the upstream bridge, which captures its bus and device numbers. A request to a function other than 0 receives a UR completion and is not reported as an error.
   * - Type 1 configuration request on the upstream port
     - Consumed when the bus is the upstream bridge's secondary bus (device d addresses downstream bridge d; other devices are unsupported). Rewritten to Type 0 and forwarded when the bus is a downstream bridge's secondary bus and the device is 0 (other devices are unsupported, because only device 0 sits on a link). Forwarded unchanged when it lies within a downstream bridge's range. A request to a function other than 0 of a bridge receives a UR completion and is not reported as an error.
   * - Configuration request on a downstream port
     - Unsupported.
   * - Message routed to the root complex
     - Forwarded to the upstream port.
   * - Message broadcast from the root complex
     - Forwarded to every downstream port whose link is up.
   * - Message with local routing
     - Consumed, except INTx and Type 1 vendor-defined messages, as below.
   * - PME_TO_Ack (gathered routing) from a downstream port
     - Forwarded to the upstream port in the port's posted order, unchanged, like a message routed to the root complex. None of the forwarded ones leaves. The upstream port sends exactly one PME_TO_Ack of its own after every member of the round has delivered its own (see PME_TO_Ack).
   * - Message with gathered routing on the upstream port
     - Unsupported.
   * - INTx message from a downstream port
     - Forwarded to the upstream port in the port's posted order, swizzled by the source's device number and collapsed as it leaves (a message that does not change the collapsed wire is not sent). When a downstream link goes down, every INTx wire of that port is deasserted in the port's posted order (see Link down on a downstream port).
   * - I/O request
     - Unsupported.
   * - Request to a port whose link is down
     - As no route.

A change of ``i_link_up`` in cycle c is used by every routing decision made from cycle c+1 on, also while broadcasts from the upstream port follow each other without a gap. A broadcast takes its destination mask from the link states of the cycle in which its end is resolved, three cycles after its last beat, so a broadcast that ends just before a link comes up does not reach that port, and a TLP routed to a port whose link then goes down is discarded at that port (a request receives UR).

An unsupported non-posted request receives a completion with status UR from the bridge that received it. An unsupported posted request is dropped. Both are reported as errors. A completion with no route is dropped and reported as an unexpected completion. A Type 1 vendor-defined message with local routing that is not a peer congestion notice is dropped silently (see Congestion notices). The Type 1 to Type 0 rewrite is the only change the switch makes to a forwarded TLP, apart from the INTx swizzle.

PME_TO_Ack
~~~~~~~~~~

The upstream port gathers the PME_TO_Ack messages of the downstream ports in rounds. A round opens when the upstream port receives a PME_Turn_Off and broadcasts it. Its members are the downstream ports that the broadcast is sent to, which are the downstream ports whose link is up as it is routed (see Routing). The upstream port drops each forwarded PME_TO_Ack as it reaches the head of the port's posted queue, and marks its source port as having answered. A round ends when every member whose link is still up has answered, or when the link of the last member that had not answered goes down. The switch then sends one PME_TO_Ack on the upstream port, at the next TLP boundary, on the VC of TC 0. A fall of the upstream link ends the round without a message. Because each forwarded acknowledgement leaves the posted queue behind every earlier posted TLP of its VC, the switch's PME_TO_Ack leaves after every posted TLP that each downstream port sent to the upstream port before its own PME_TO_Ack, PM_PME messages included (PCI Express Base Specification, PME synchronization in the power management chapter).

The message is built as the base specification gives it for a switch's upstream port. It takes one posted header credit and no data credit.

============================ =================================================================
Field                        Value
============================ =================================================================
Fmt, Type                    001b (4-dword header, no data), 1 0101b (gathered and routed to the root complex)
TC, attributes, Length       0
Requester ID                 the ID of the upstream bridge
Tag                          0
Message code                 0001 1011b (PME_TO_Ack)
Bytes 8 to 15                0
============================ =================================================================

A downstream port whose link comes up after the PME_Turn_Off was routed is not a member, because it never received the PME_Turn_Off, and the round ends without its acknowledgement. This holds also when its link comes up before any member has answered. A member whose link goes down leaves the round and does not rejoin it when its link comes back. A PME_TO_Ack from a port that is not a member, or one that arrives while no round is open, is dropped and not counted. If every member's link goes down before the round ends, the round ends without a message. A PME_Turn_Off that finds no downstream link up is dropped (see Routing), opens no round and is not answered.

A PME_Turn_Off that is broadcast while a round is open joins that round. The ports it is sent to become members too, the answers already taken still count, and the round ends with one PME_TO_Ack for both. A second PME_TO_Ack from a port in the same round changes nothing. One that arrives after the round has ended is dropped, or counted in the next round if a further PME_Turn_Off has been broadcast by then.

Link down on a downstream port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the link of a downstream or inter-switch port goes down, the switch sends a Deassert_INTx for each pin, INTA to INTD, toward the upstream port, behind every TLP that the port received before its link went down. Like the port's other INTx messages they are swizzled and collapsed as they leave the upstream port, and one that does not change the collapsed wire is not sent. A wire that the port held asserted is therefore released, also when the port's Assert_INTx is still waiting in the switch when the link goes down.

The messages are built as the base specification gives them for a switch's downstream port:

============================ =================================================================
Field                        Value
============================ =================================================================
Fmt, Type                    001b, 1 0100b (4-dword header, no data, local routing)
TC, Attr, TD, EP, Length     0
Requester ID                 the ID of the port's own bridge (its bus is the upstream bridge's
                             secondary bus, its device number is the port number)
Tag, bytes 8 to 15           0
Message code                 0010 0100b to 0010 0111b (Deassert_INTA to Deassert_INTD)
============================ =================================================================

They are dropped when the upstream port's link is down, and no error is reported. They are not counted in the port's ``RX_TLPS``, ``RX_DWORDS`` or ``RX_DROPS``. A link that goes down while ``i_rst_n`` is low, or that is down when ``i_rst_n`` rises, sends none. The upstream port's collapsed wires are not cleared when the upstream link itself goes down.

Ordering
--------

A stream is the traffic from one ingress port to one egress port in one VC and one class, where the class is posted, non-posted or completion. For each pair of ports and each VC, the switch keeps the ordering rules of the base specification for a switch:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Behaviour
   * - Posted after posted
     - Never passes, unless the later one has Relaxed Ordering set, or ID-Based Ordering set and a different requester ID. Such a TLP may pass.
   * - Non-posted after posted
     - Never passes.
   * - Completion after posted
     - Never passes, unless the completion has Relaxed Ordering set. Then it may pass.
   * - Completion after completion
     - Never passes (all completions of a stream keep their order).
   * - Non-posted after non-posted
     - Never passes.
   * - Posted after non-posted or completion
     - Passes when the earlier TLP is blocked, for example by credits.

Traffic from different ingress ports, or in different VCs, has no order between them, and the switch may interleave it freely, also when it targets the same address. Two TLPs that the same ingress port sends to different egress ports have no order between them either.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Action
   * - Malformed TLP (format, type, length, payload over Max_Payload_Size, prefix, overlong or missing end)
     - Dropped at its end, credits returned, error reported and logged.
   * - Receiver overflow (more than the advertised credits)
     - Dropped, error reported and logged.
   * - No route, I/O request, configuration request on a downstream port, forwarding disabled
     - Non-posted: UR completion. Posted: dropped. Reported.
   * - Completion with no route
     - Dropped, reported as unexpected completion.
   * - Poisoned TLP
     - Forwarded unchanged, status set.
   * - Egress link down
     - TLPs queued for the port and arriving for it are discarded and counted, each non-posted request is completed with UR to its source. A beat held at the output in the cycle in which ``i_link_up`` falls is not presented, and its TLPs are discarded the same way.

Congestion notices
------------------

The depth of an egress queue is the number of cells held for one egress port and VC in the reorder buffer and the output queue together. When it reaches ``CONG_THRESHOLD``, the switch starts to sample the requests that arrive for that queue, and keeps sampling them until the depth falls below ``CONG_THRESHOLD`` minus ``CONG_HYSTERESIS`` or reaches zero. A threshold of 0 turns notices off. Each sample becomes a congestion notice to the requester of the sampled request, unless one of these holds:

* The same requester ID was sent a notice within the last ``NOTICE_INTERVAL`` cycles. The switch remembers the last eight requesters it notified.
* Any notice was sent within the last ``NOTICE_GLOBAL_INTERVAL`` cycles.
* A notice sent earlier on the same ingress port has not left yet.
* Another egress port's sample was taken in the same cycle. One sample a cycle is taken, round robin over the egress ports.

A request whose requester ID is that of one of the switch's bridges, such as a Deassert_INTx that the switch sends when a downstream link goes down, is never sampled, so it neither becomes a notice nor counts toward the limits above.

An interval of 0 turns that limit off. A sample that is not sent is dropped and not counted. The notice leaves on the port on which the sampled request arrived, at that port's next TLP boundary, ahead of forwarded traffic. The first notice after a crossing leaves within 128 cycles when requests for the queue arrive in every cycle from the crossing on, no earlier notice waits on their ingress port, their requester was not notified within ``NOTICE_INTERVAL``, and ``NOTICE_GLOBAL_INTERVAL`` is at most 100.

A notice is a Vendor_Defined Type 1 message with a 4-dword header and no data:

===== ======= ===================================================================
Dword Bits    Field
===== ======= ===================================================================
0     31:29   Fmt 001b
0     28:24   Type 10010b (routed by ID)
0     23:0    TC 0, attributes 0, Length 0
1     31:16   Requester ID: the ID of the bridge of the port it leaves by
1     15:8    Tag 00h
1     7:0     Message code 7Fh
2     31:16   Destination ID: the requester ID of the sampled request
2     15:0    Vendor ID: ``NOTICE_VENDOR_ID``
3     31:28   Notice format 1h
3     27:24   Egress port of the congested queue
3     23      VC of the congested queue
3     22:16   Level: the queue depth in cells when the request was sampled,
              divided by 8 and rounded down, 127 for 1,016 cells or more
3     15:0    Hold time in cycles: ``NOTICE_INTERVAL``
===== ======= ===================================================================

The bridge IDs are those of the Routing section. The upstream bridge uses its captured bus and device numbers and function 0, and downstream bridge d uses the upstream bridge's secondary bus, device d and function 0. A notice that leaves downstream port 3 while the upstream bridge's secondary bus is 2, for example, carries requester ID 0218h. A requester that receives a notice should slow its traffic toward the reported egress for the hold time.

The switch terminates a notice that a peer switch sends to it when the notice is a Vendor_Defined Type 1 message with a 4-dword header and no data, its vendor ID equals ``NOTICE_VENDOR_ID``, its dword 3 carries format 1h, and it is either routed by ID to one of the switch's bridges (on any port) or has local routing and arrives on a port whose active role is inter-switch. Such a notice sets ``EVENT_STATUS.PEER_NOTICE`` bit 16+p for its port p, adds one to that port's ``PEER_NOTICES`` and is latched in its ``PEER_LAST``. For the hold time in its dword 3, port p is treated as a congested egress: requests that arrive for port p on either VC are sampled and their requesters are sent notices under the limits above, with egress p and the level of the queue at which they were sampled. A later notice on the same port restarts the hold time. Every other Vendor_Defined Type 1 message that the switch consumes is dropped silently and not counted, in particular one with local routing on a port that is not inter-switch, one with another vendor ID or format, and one with data.

Registers
---------

The management controller reaches the switch through one APB4 slave port with a 16-bit byte address and 32-bit data. Every register is 32 bits wide and sits at a dword-aligned offset. The C header ``sw/ins_regs.h`` gives the same offsets, field masks and shifts under the names used here, with the prefix ``INS_``.

Bus protocol
~~~~~~~~~~~~

Every transfer takes exactly one wait state. ``o_pready`` is low in the first cycle of the access phase and high in the second, and read data and ``o_pslverr`` are valid in that second cycle. A write takes effect at the end of the cycle in which ``o_pready`` is high, and so does the side effect of a read that pops the error log.

``o_pslverr`` is asserted, and nothing is written or popped, for an offset that no register in the table below occupies, for an offset with bits 1:0 not zero, for a statistics block or a peer notice word of a port at or above ``NUM_PORTS``, and for the words +0x0C and +0x1C of every statistics block. Writes to read-only registers are ignored without an error.

``i_pstrb`` is honoured on every writable register. A byte lane whose strobe is low leaves its bits unchanged, and a write-1-to-clear or command bit in such a lane has no effect.

While ``i_mgmt_rst_n`` is low, ``o_pready`` is low and a transfer in progress waits. It completes normally once the reset is released, and a transfer can start in the first cycle after release.

Access types
~~~~~~~~~~~~

=========== ==================================================================================
Access      Behaviour
=========== ==================================================================================
RW          Read and write. Bits outside the defined fields read 0 and ignore writes.
RO          Read only.
W1C         Read, and write 1 to clear. A hardware set in the same cycle as the clear wins.
WO          Write only, reads 0. Writing 1 starts the action, writing 0 does nothing.
=========== ==================================================================================

Reset domains
~~~~~~~~~~~~~

Registers in the management domain are reset by ``i_mgmt_rst_n`` alone and keep their values through a core reset. The active port roles and TC-to-VC map are in the core domain and are loaded during a core reset (see Resets). A management reset therefore never changes them, and a write to ``ROLE`` or ``TC_VC`` takes effect at the next core reset.

Reset values make the switch run in pinned mode on all planes, with port 0 upstream, every other port downstream and every traffic class on VC0. The reset values of the core-domain registers in the table are those seen after a core reset with ``ROLE`` and ``TC_VC`` at their own reset values. Reset values that depend on the parameters are given for 16 ports and 4 planes, and the field lengths shrink with ``NUM_PORTS`` and ``NUM_PLANES``.

Register summary
~~~~~~~~~~~~~~~~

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
0x0044 ``TOLERANCE``              RW     0x00000010   mgmt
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
0x0100 ``PEER_NOTICES`` of port 0   RO     0x00000000   mgmt
0x0104 ``PEER_LAST`` of port 0      RO     0x00000000   mgmt
0x1000 ``STATS`` block of port 0  RO     0x00000000   mgmt
====== ========================== ====== ============ ======

``PLANE_STATE`` shows the balancer's live plane states and reads 0 while every plane is active.

Identification
~~~~~~~~~~~~~~

``ID`` holds the ASCII characters ``INSW``. ``VERSION`` holds the register map version, major in bits 31:16 and minor in bits 15:0.

====== ============== ===== ===========================================
Bits   Field          Reset Description
====== ============== ===== ===========================================
4:0    ``PORTS``      16    ``CONFIG``: the ``NUM_PORTS`` parameter
10:8   ``PLANES``     4     ``CONFIG``: the ``NUM_PLANES`` parameter
17:16  ``VCS``        2     ``CONFIG``: virtual channels per port
====== ============== ===== ===========================================

Port roles
~~~~~~~~~~

``ROLE`` and ``ROLE_ACTIVE`` hold a 2-bit role per port, port p in bits 2p+1:2p. The encodings are 0 for downstream, 1 for upstream and 2 for inter-switch. The encoding 3 is reserved and becomes downstream when it is latched.

Exactly one port should be programmed as upstream. When the core leaves reset, the lowest-numbered port programmed as upstream becomes the upstream port, or port 0 if none is. ``ROLE_ACTIVE`` shows the roles in use, in which the chosen port is upstream and every other port programmed as upstream is downstream. ``UPSTREAM.ERROR`` is set when the number of ports programmed as upstream was not one.

====== ============== ===== ==================================================
Bits   Field          Reset Description
====== ============== ===== ==================================================
3:0    ``PORT``       0     ``UPSTREAM``: the active upstream port
8      ``ERROR``      0     ``UPSTREAM``: not exactly one upstream port was programmed
====== ============== ===== ==================================================

Traffic class map
~~~~~~~~~~~~~~~~~

Bit t of ``TC_VC`` and ``TC_VC_ACTIVE`` is the VC of traffic class t, for t from 0 to 7. The map is latched at core reset like the roles.

Planes and policy
~~~~~~~~~~~~~~~~~

Bit k of ``PLANE_ENABLE`` enables plane k. Clearing it starts the plane's drain, and setting it returns the plane to service at once. A request that would leave no plane enabled is refused by the balancer and raises ``DISABLE_REFUSED``, and the register keeps the value written.

``PLANE_STATE`` holds a 2-bit state per plane, plane k in bits 2k+1:2k: 0 active, 1 draining, 2 disabled.

Bit v of ``VC_POLICY`` selects the policy of VC v: 0 pinned, 1 adaptive.

Balancer and congestion settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these registers holds one field in its low bits. The units are those of the unit that uses the setting.

============================ ====== ======= =====================================================
Register                     Bits   Reset   Description
============================ ====== ======= =====================================================
``PROF_WINDOW``              15:0   2048    Profiler window in cycles, 0 stops the profiler
``TOLERANCE``                7:0    16      Share threshold above which the planner attaches a plane
``PAIR_LIMIT``               7:0    64      Most pairs the planner writes in one window
``CONG_THRESHOLD``           9:0    256     Queue depth per egress and VC that starts notices, in cells
``CONG_HYSTERESIS``          9:0    64      Depth below the threshold at which notices stop, in cells
``FLAG_THRESHOLD``           4:0    4       Waiting inputs at which a plane is flagged congested
``FLAG_HYSTERESIS``          4:0    2       Waiting inputs below the threshold at which the flag clears
``NOTICE_INTERVAL``          15:0   1024    Least cycles between notices to one requester, and the hold time sent in notices
``NOTICE_GLOBAL_INTERVAL``   15:0   64      Least cycles between any two notices
``NOTICE_VENDOR_ID``         15:0   0       Vendor ID sent in and matched on congestion notices
``VC_WEIGHT``                3:0    1       Weight of VC0 in the output arbiter
``VC_WEIGHT``                7:4    1       Weight of VC1 in the output arbiter
============================ ====== ======= =====================================================

The first profiler window after a core reset starts when the core leaves reset, and the first window after a non-zero ``PROF_WINDOW`` is written over 0 starts when that value takes effect. A non-zero value written over another one applies to the window in progress, which ends in the next cycle if it has already run that long.

The vendor ID resets to 0, so you must program the product's own vendor ID before you enable adaptive policy or rely on notices.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

``EVENT_STATUS``, ``EVENT_ENABLE`` and ``EVENT_PENDING`` share one layout. ``EVENT_PENDING`` is ``EVENT_STATUS`` AND ``EVENT_ENABLE``. ``o_irq`` is registered and goes high in the cycle after a bit of ``EVENT_PENDING`` becomes set. It stays high until every pending bit is cleared or disabled, and it is low while ``i_mgmt_rst_n`` is low.

The switch also sends an MSI through the upstream bridge when that bridge has MSI and Bus Master Enable set. One MSI is sent each time an event bit that is enabled in ``EVENT_ENABLE`` goes from clear to set in ``EVENT_STATUS``, so an event that is already pending sends no second MSI until you clear it. Setting a bit of ``EVENT_ENABLE`` whose event is already set in ``EVENT_STATUS`` sends no MSI, although the event becomes pending and raises ``o_irq``.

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
~~~~~~~~~

The error log is a FIFO of 16 entries. Each entry holds the port on which the error was seen, its kind and the first four dwords of the TLP header. ``ERRLOG_INFO``, ``ERRLOG_HDR0`` to ``ERRLOG_HDR3`` show the oldest entry. To read an entry, read the info and header words and finish with ``ERRLOG_HDR3``. That read pops the entry. You can also pop the oldest entry by writing 1 to ``ERRLOG_CTRL.POP``. A pop of an empty log does nothing, and every word of an empty log reads 0.

Every error that the switch reports is either written to the log or counted in ``ERRLOG_OVERFLOW``, never both and never neither. Errors are collected per port in two lanes. The receive side of a port passes on at most two TLPs a cycle, in the order in which they started, and an error is held in the lane of its TLP's place among them (lane 0 for the first). Each port and lane holds one error, and each lane writes one held error a cycle to the log, round robin over the ports, so up to two errors a cycle reach the log. An error that arrives at a port and lane whose held error has not been written yet is not logged, and neither is an error that reaches a log holding 16 entries (a pop in the same cycle makes room first). Each such error adds one to ``ERRLOG_OVERFLOW`` and sets ``LOG_OVERFLOW``. The count saturates at 65,535 and is cleared by ``ERRLOG_CTRL.CLEAR_OVERFLOW``. A port's errors are logged in arrival order when no other port errs in the same cycles. Otherwise its errors in different lanes may be logged out of order, and only then can errors be lost before the log is full. A TLP cut by a missing end and the TLP whose start reveals the cut may be logged in either order. Entries written in the same cycle are in lane order (lane 0 first). Entries of different ports have no defined order.

The header words hold the first four dwords of the TLP as received, so for a TLP with a 3-dword header and data ``ERRLOG_HDR3`` holds its first payload dword. ``ERRLOG_HDR3`` of a TLP of three dwords is not defined.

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
~~~~~~~~~~

Each port has a block of eight words at 0x1000 + 0x20 × p. The TLP and dword counters are 32 bits and wrap, so you compute rates from the difference of two reads. The drop counters are 32 bits and saturate. A count reaches its counter two cycles after the core presents it. Writing 1 to ``STATS_CTRL.CLEAR`` (bit 0) clears every counter of every port, and counts presented in the cycle before the clear takes effect are lost. Nothing is counted while the core is in reset.

====== ============== ==============================================================
Offset Name           Counts
====== ============== ==============================================================
+0x00  ``RX_TLPS``    TLPs received on the port, wrapping
+0x04  ``RX_DWORDS``  dwords of those TLPs, header included, wrapping
+0x08  ``RX_DROPS``   TLPs dropped at the ingress, saturating (see below)
+0x10  ``TX_TLPS``    TLPs sent on the port, wrapping
+0x14  ``TX_DWORDS``  dwords of those TLPs, wrapping
+0x18  ``TX_DROPS``   TLPs discarded at the egress while its link was down, saturating
====== ============== ==============================================================

The words at +0x0C and +0x1C are not defined and answer with ``o_pslverr``.

``RX_TLPS`` counts every TLP received, dropped ones included. The Deassert_INTx messages that the switch makes when a downstream link goes down are not counted. ``RX_DROPS`` counts every TLP that the ingress drops: malformed TLPs, receiver overflows, posted requests and completions without a route, and the messages that are dropped silently (a broadcast with no port to go to, and a Type 1 vendor-defined message with local routing on a port that is not inter-switch). A non-posted request that is answered with UR is not counted in ``RX_DROPS``. A TLP that is cut at the ingress, because it overflows its credits, fails a header check, runs past its cell allowance or loses its end, adds eight dwords to ``RX_DWORDS`` for each cell it wrote. A TLP that overflows its credits or fails a header check writes only its header cell, so it adds its own dwords if it has eight or fewer, and eight otherwise.

Peer notice registers
~~~~~~~~~~~~~~~~~~~~~

Port p has ``PEER_NOTICES`` at 0x0100 + 8 × p and ``PEER_LAST`` at 0x0104 + 8 × p. ``PEER_NOTICES`` counts the peer notices terminated on the port (see Congestion notices) and saturates at 0xFFFFFFFF. ``PEER_LAST`` holds dword 3 of the last one, 0 if none. Both are cleared by ``STATS_CTRL.CLEAR`` and by the management reset, and a core reset does not change them. A count reaches its register two cycles after the notice is seen, like the statistics. The register header gives them as ``INS_PEER_NOTICES(p)`` and ``INS_PEER_LAST(p)``, and the fields of dword 3 as ``INS_NOTICE_*``.

Latency and progress
--------------------

A 64-byte completion through an idle switch leaves its egress within 48 cycles of entering, counted from the first beat in to the first beat out. Every accepted TLP leaves within 20,000 cycles plus the time during which its egress link withholds the credits it needs, provided the management settings are not changed meanwhile. A completion that the switch generates for an accepted request (UR or configuration) leaves within the same bound, counted from the request's last beat in. The design specification, section Exit bound, says which parts of this bound are proven. Posted TLPs are never held behind blocked non-posted requests or completions.
