ins_cfg
=======

``ins_cfg`` holds the sixteen virtual PCI-to-PCI bridges of the switch, one per port, and generates every TLP that the switch itself sends. Each bridge is a Type 1 function with the PCI Express capability and the MSI capability. The bridge of the upstream port appears as the upstream port of a switch, and every other bridge, inter-switch ports included, as a downstream port. One pipeline serves the 32 local queues of ``ins_ibuf`` and the link-down discards of ``ins_tx``. It answers configuration requests, completes UR-marked requests and consumes the messages that end in the switch. A separate path turns the errors found by ``ins_rx`` into status bits, error messages and error log entries.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``i_cfg``
     - in
     - Settings from ``ins_mgmt``. Only ``role`` and ``upstream_port`` are read.
   * - ``i_link_up``, ``i_link_speed``, ``i_link_width``
     - in
     - Link state of every port, shown in Link Status.
   * - ``o_link_disable``, ``o_hot_reset``
     - out
     - Link Disable and hot reset request per port.
   * - ``o_bridge``
     - out
     - Bus numbers, windows, enables and Max_Payload_Size of every bridge, to every ``ins_rx``.
   * - ``i_local_p``, ``i_local_np``, ``o_local_p_pop``, ``o_local_np_pop``
     - 
     - Heads of the posted and non-posted local queues of every port. A pop is asserted only while the head is valid.
   * - ``o_local_tlp``, ``i_local_tlp_ready``
     - 
     - Generated TLPs to the local queue of every ``ins_tx``, valid/ready.
   * - ``i_err``
     - in
     - Errors found by every ``ins_rx``, two lanes per port.
   * - ``i_ur``, ``o_ur_ready``
     - 
     - Non-posted requests discarded by a link-down egress, valid/ready.
   * - ``i_event_msi``
     - in
     - One-cycle request from ``ins_mgmt`` for a switch event MSI. It reads low when it is left unconnected.
   * - ``o_notice``
     - out
     - Type 1 vendor-defined messages to ``ins_cong``, one cycle each.
   * - ``o_err_log``
     - out
     - Error log entries to ``ins_mgmt``, at most one per lane a cycle, and the count of errors that found no room.

The parameters ``VENDOR_ID`` and ``DEVICE_ID`` set the identification of every bridge. They default to 0x0000 and 0x0001, and you must set them to the values assigned to the product. Note that enumeration software takes an ID dword of all zeros for an empty slot, which is why the Device ID default is not 0.

Bridge identity
---------------

The upstream bridge captures its bus and device number from every Type 0 configuration write it completes, and answers that write with the captured number already in place. Its ID is that bus and device with function 0, and it is 0 after a core reset. Downstream bridge d is device d on the secondary bus of the upstream bridge, so its ID is (secondary bus of the upstream bridge, d, 0). Every bridge uses its own ID as Completer ID and Requester ID.

Configuration space
-------------------

Every bridge implements the first 256 bytes of configuration space. Dwords not in the table below read 0 and ignore writes, and so does the extended space from offset 0x100. A bit is written only when its byte enable is set. Reset values are those after a core reset.

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 12 46

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x00
     - Vendor ID, Device ID
     - RO
     - parameters
     - ``VENDOR_ID`` in bits 15:0, ``DEVICE_ID`` in bits 31:16.
   * - 0x04
     - Command, Status
     - RW, RW1C
     - 0x00100000
     - RW: Memory Space Enable (1), Bus Master Enable (2), Parity Error Response (6), SERR# Enable (8). RO 1: Capabilities List (20). RW1C: Signaled System Error (30), Detected Parity Error (31).
   * - 0x08
     - Revision ID, Class Code
     - RO
     - 0x06040000
     - PCI-to-PCI bridge.
   * - 0x0C
     - Cache Line Size, Header Type
     - RW, RO
     - 0x00010000
     - RW: Cache Line Size (7:0), no effect. Header Type 1.
   * - 0x18
     - Bus numbers
     - RW
     - 0
     - Primary (7:0), Secondary (15:8), Subordinate (23:16).
   * - 0x1C
     - I/O Base and Limit, Secondary Status
     - RO, RW1C
     - 0
     - No I/O window. RW1C: Received System Error (30), Detected Parity Error (31).
   * - 0x20
     - Memory Base and Limit
     - RW
     - 0
     - Address bits 31:20 of the base in bits 15:4 and of the limit in bits 31:20.
   * - 0x24
     - Prefetchable Base and Limit
     - RW
     - 0x00010001
     - As memory, with bits 3:0 and 19:16 reading 1 (64-bit).
   * - 0x28, 0x2C
     - Prefetchable Base and Limit Upper 32 Bits
     - RW
     - 0
     - Address bits 63:32.
   * - 0x34
     - Capabilities Pointer
     - RO
     - 0x40
     - 
   * - 0x3C
     - Interrupt Line, Bridge Control
     - RW
     - 0
     - Interrupt Line (7:0), no effect. Parity Error Response Enable (16), SERR# Enable (17), Secondary Bus Reset (22).
   * - 0x40
     - PCI Express Capabilities
     - RO
     - see fields
     - ID 0x10, next 0x80, version 2, port type 5 on the upstream bridge and 6 on the others, Slot Implemented 0.
   * - 0x44
     - Device Capabilities
     - RO
     - 0x00008001
     - Max_Payload_Size Supported 256 bytes, Role-Based Error Reporting. On the upstream bridge, Captured Slot Power Limit Value (25:18) and Scale (27:26).
   * - 0x48
     - Device Control, Device Status
     - RW, RW1C
     - 0x00002810
     - RW: the four reporting enables (3:0), Enable Relaxed Ordering (4, reset 1), Max_Payload_Size (7:5), Enable No Snoop (11, reset 1), Max_Read_Request_Size (14:12, reset 512 bytes). RW1C: Correctable (16), Non-Fatal (17), Fatal (18) and Unsupported Request Detected (19).
   * - 0x4C
     - Link Capabilities
     - RO
     - see fields
     - 32 GT/s, x16, no ASPM, Data Link Layer Link Active Reporting Capable on downstream bridges, ASPM Optionality Compliance, Port Number (31:24).
   * - 0x50
     - Link Control, Link Status
     - RW, RO
     - 0
     - RW: Link Disable (4, downstream bridges only, RO 0 upstream), Common Clock Configuration (6), Extended Synch (7). RO: Current Link Speed (19:16) and Negotiated Link Width (25:20) from ``i_link_speed`` and ``i_link_width``, Data Link Layer Link Active (29) from ``i_link_up`` on downstream bridges.
   * - 0x6C
     - Link Capabilities 2
     - RO
     - 0x0000003E
     - Supported speeds 2.5 to 32 GT/s.
   * - 0x70
     - Link Control 2
     - RW
     - 0x00000005
     - Target Link Speed (3:0), no effect.
   * - 0x80
     - MSI Message Control
     - RW
     - 0x00800005
     - ID 0x05, next 0. RW: MSI Enable (16), Multiple Message Enable (22:20). RO: one vector, 64-bit capable.
   * - 0x84, 0x88
     - MSI Message Address
     - RW
     - 0
     - Address bits 31:2 and 63:32.
   * - 0x8C
     - MSI Message Data
     - RW
     - 0
     - Data (15:0).

``o_bridge`` carries the bridge ID (``id``, as given under Bridge identity), the bus numbers, windows, Memory Space and Bus Master Enables and Max_Payload_Size of every bridge. It changes in the cycle after the completing write. ``ins_cong`` takes the ID as the Requester ID of the congestion notices that leave by that port.

Structure
---------

The unit is split over five modules. ``ins_cfg`` holds the port roles, the
bridge IDs, the decode and access stages and the resets, and instantiates the
others: ``ins_cfg_bridge`` (one configuration space per port),
``ins_cfg_err`` (error status, messages and log entries), ``ins_cfg_arb``
(the choice of the next local request and the completion slot reservation)
and ``ins_cfg_out`` (the completion slots, the posted slot with error
messages and MSI, and the presentation on ``o_local_tlp``).

Local queues
------------

Each port offers up to three sources: the head of its non-posted local queue, the head of its posted local queue and its link-down discard. Every source that produces a completion needs the completion slot of its destination port, which is its own port for the non-posted queue and the discard's source port for a discard. A source is offered only while that slot is free. The offers are registered. A round-robin arbiter picks one source in each port, a second one picks a port, and the winner is popped in the next cycle. At most one source is taken a cycle. In the cycle after a slot is reserved no source that needs a slot is offered, so completions are generated at most every other cycle.

A taken entry passes a decode stage and an access stage. Without contention, a completion is presented on ``o_local_tlp`` five cycles after its request reached the head of its queue. Entries of one queue are handled in order, and so are the completions they produce.

Each port has one completion slot. The upstream port also has one posted slot, filled with an error message or an MSI, in that order of priority. When both slots of the upstream port hold a TLP, the posted one is presented first unless a completion is already being presented. A presented TLP stays unchanged until it is taken.

Configuration requests
----------------------

A non-posted entry that is not marked UR and is not a completion is served as a configuration request when all of the following hold: it came from the upstream port, it is a Type 0 or Type 1 configuration read or write with a 3-dword header, its function number is 0, and for Type 1 its device number is a port other than the upstream port. A Type 0 request targets the upstream bridge and a Type 1 request targets bridge d, where d is its device number. The bus number of a Type 1 request is not checked, because ``ins_rx`` only queues those whose bus is the secondary bus of the upstream bridge.

A read is answered with a CplD of one dword. A write is answered with a Cpl. Both carry Successful status, Byte Count 4, Lower Address 0, and the Requester ID, Tag (including the two extended tag bits), TC and attributes of the request. Register data is placed in the payload with register byte 0 as the first payload byte.

UR completions
--------------

These entries are completed with Unsupported Request status (a Cpl with no data):

* a non-posted entry marked UR, from any port, completed to that port with the ID of that port's bridge,
* a non-posted entry that is not a valid configuration request as above, completed to its port with that port's bridge ID,
* a link-down discard on port e, completed to the discard's source port with the ID of bridge e.

A UR completion of a memory read (Type 0 or 1, no data) carries the Byte Count of the whole request and the Lower Address of its first enabled byte, from Length and the byte enables as the base specification gives them. Every other UR completion carries Byte Count 4 and Lower Address 0. A completion that reaches a local queue is popped and dropped.

Terminated messages
-------------------

Posted local entries are consumed and produce no TLP, except as listed here. PME_TO_Ack never reaches a local queue from a downstream port, because ``ins_rx`` forwards it to the upstream port like any posted TLP, and the upstream ``ins_tx`` sends one acknowledgement for all of them. One that reaches a local queue anyway is dropped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Message
     - Action
   * - Set_Slot_Power_Limit with data, on the upstream port
     - Payload byte 0 is captured as the Slot Power Limit Value and bits 1:0 of payload byte 1 as the Scale, shown in the upstream bridge's Device Capabilities.
   * - Type 1 vendor-defined message (code 0x7F)
     - Passed to ``ins_cong`` on ``o_notice`` with the port and the first cell, in the cycle after its decode.
   * - Anything else, including completions
     - Dropped.

Errors
------

An error found by ``ins_rx`` on port p is charged to bridge p. The table gives its class and the Device Status bits it sets. A posted request is a memory write or a message.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Error
     - Class
     - Status set
   * - Malformed TLP, receiver overflow
     - Fatal
     - Fatal Error Detected.
   * - Unsupported request, posted
     - Non-fatal
     - Non-Fatal and Unsupported Request Detected.
   * - Unsupported request, non-posted
     - Advisory
     - Correctable, Non-Fatal and Unsupported Request Detected.
   * - Unexpected completion
     - Advisory
     - Correctable and Non-Fatal Error Detected.
   * - Poisoned TLP
     - Advisory
     - Correctable and Non-Fatal Error Detected, and Detected Parity Error in Status on the upstream bridge or in Secondary Status on a downstream bridge.

Bridge p then requests a message with its own ID under its own enables:

* ERR_COR for an advisory error, if Correctable Error Reporting Enable is set,
* ERR_NONFATAL for a non-fatal error, if Unsupported Request Reporting Enable is set and either Non-Fatal Error Reporting Enable or SERR# Enable is set,
* ERR_FATAL for a fatal error, if Fatal Error Reporting Enable or SERR# Enable is set.

If bridge p requests ERR_NONFATAL or ERR_FATAL with SERR# Enable set, its Signaled System Error bit is set. The downstream bridges sit on the secondary bus of the upstream bridge, so their messages pass through it. A downstream bridge's message is sent only if the upstream bridge's Bridge Control SERR# Enable is set, and for ERR_NONFATAL and ERR_FATAL also its Command SERR# Enable. A requested ERR_NONFATAL or ERR_FATAL from a downstream bridge sets the upstream bridge's Received System Error whether or not it is sent. The upstream bridge's own messages are not gated by its Bridge Control.

Each bridge holds at most one pending message of each severity. Errors that arrive while it is pending are covered by that message. Pending messages are chosen in turn over the bridges, the most severe first within a bridge, and one chosen message waits in a staging register for the posted slot of the upstream port (Msg, routing 000, 4-dword header). A message stops being pending when it is staged, so an error that arrives after that requests a new message.

Every error is also offered to the error log. Each port and lane holds one entry until it is sent on ``o_err_log``. Each lane sends one holding register a cycle, round-robin over the ports, so two entries can leave in one cycle and the two lanes of one port never hold each other up. An error that arrives while its holding register is full and not being sent is not logged, but is added to ``o_err_log.lost`` in the next cycle, and ``ins_mgmt`` counts it as an overflow. It still sets status and requests messages. Every error is therefore either logged or counted.

MSI
---

A bridge sends MSI only while its MSI Enable and Bus Master Enable are both set. An event that happens while they are not set is dropped. The upstream bridge sends one MSI for each ``i_event_msi`` pulse. A downstream bridge sends one MSI for each change of its port's ``i_link_up``. The MSI is a memory write of one dword with first byte enables 1111, the bridge's ID as Requester ID, Tag 0, and the Message Data in payload bytes 0 and 1. A 3-dword header is used when the address bits 63:32 are 0, and a 4-dword header otherwise. Each bridge holds one pending MSI, and MSI are sent in turn over the bridges through the posted slot of the upstream port.

Resets and link control
-----------------------

``o_hot_reset`` is driven directly from ``i_rst_n`` while the core is in reset, on every port whose role is not upstream. After reset it follows Secondary Bus Reset. A downstream bridge's bit drives its own port. The upstream bridge's bit drives every other port and holds every downstream bridge in reset, so their registers return to their reset values. ``o_link_disable`` follows Link Disable of each downstream bridge.

While ``i_rst_n`` is low no queue is popped, no discard is taken and ``o_local_tlp`` is not valid. Every register, pending message, log entry, PME record and slot is cleared. The unit copies ``upstream_port`` while the core is in reset and in the first cycle after, so a request can be presented in the first cycle after reset.

Not implemented
---------------

* INTx virtual-wire state for the upstream ``ins_tx``. No port exists for it.
* AER, ARI, slot registers and hot-plug, and ASPM.
* Master Data Parity Error, Signaled and Received Target Abort and Received Master Abort are not set and read 0.
* Errors reported on ``ERR_*`` messages that downstream devices send are forwarded by ``ins_rx`` without the Bridge Control SERR# Enable gate, because ``bridge_cfg_t`` does not carry it.

Verification
------------

The unit tests are ``dv/units/cfg/test_cfg.py`` and ``dv/units/cfg/test_cfg_err.py`` on the harness ``tb_cfg.sv``. Expected completions, register values, status bits and messages come from a Python model in ``cfg_bench.py`` typed from this page. ``make test`` runs both on the simulator and on Verilator at 16 ports. Run with ``tools/cocotb_sim.sh``, the command ``make test`` uses, every test passed on both at seed 1. Both modules also passed on both simulators at 4 ports, run by hand with ``NUM_PORTS=4`` in the environment and ``-GNUM_PORTS=4`` as an extra argument of ``tools/cocotb_sim.sh``; ``make test`` does not run that size. The two modules also passed on the simulator from a random initial state of ``ins_cfg`` (``RANDOM_INIT_MODULE=ins_cfg``, seeds 3 and 5), also run by hand.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``enumeration``
     - Probe of the upstream bridge, bus and device capture, bus numbers and windows on every bridge, scan of all 32 devices and two functions of the secondary bus, ``o_bridge``.
   * - ``register_semantics``
     - Every dword of three bridges, 300 random writes with random byte enables and a read back of RO, RW and RW1C fields, extended space.
   * - ``back_to_back_requests``
     - 60 queued reads under 30% ready on the upstream port, in order, with the upstream port at 9 and an inter-switch port.
   * - ``request_latency``
     - A configuration read at the head of an idle queue is presented five cycles later.
   * - ``ur_completions``
     - 400 UR-marked requests, link-down discards and local completions on all ports under 50% ready, byte count and lower address of memory reads, order within a queue.
   * - ``error_reporting``
     - 120 random errors under random enables: status bits, messages and their gating through the upstream bridge, log entries, RW1C clearing, 32 errors in one cycle all logged, and 32 errors in each of four cycles in a row each logged or counted lost, with at least the two lanes' share logged.
   * - ``terminated_messages``
     - PME_TO_Ack from every port consumed without output, also with links down, Set_Slot_Power_Limit capture, vendor-defined notices passed on and other messages dropped.
   * - ``resets_and_link_control``
     - Hot reset during core reset, Secondary Bus Reset of a downstream and of the upstream bridge, Link Disable, core reset with queues and slots busy, and a request in the first cycle after it.
   * - ``library_encodings``
     - Configuration reads and UR-marked memory reads built by cocotbext-pcie's TLP classes, and their completions parsed by them, byte count and lower address compared with the library's own.
   * - ``msi_generation``
     - Switch event MSI with 32-bit and 64-bit addresses, link change MSI, and no MSI while disabled or without Bus Master Enable.
