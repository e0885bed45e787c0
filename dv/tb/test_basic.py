# Forwarding, messages and registers

import cocotb

from model import tlp as T
from tb import harness as H
from tb.harness import Harness


@cocotb.test()
async def test_host_to_endpoint(dut):
    """Writes, reads and completions between the host and every downstream port."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    tag = 0
    for port in h.model.downstream_ports():
        for length in (4, 64, 128, 256):
            h.write(0, port, 0x1000 + length, length, tag=tag % 256)
            tag += 1
        for length in (4, 64, 256):
            raw = T.mem_read(h.address_of(port, 0x2000), length, H.HOST_RID, tag=tag % 256)
            cpl = await h.nonposted(0, raw)
            h.check(cpl is not None and len(cpl) == 12 + length, f"port {port}: read of {length} bytes")
            tag += 1
        h.log.info("port %d: host writes and reads done", port)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_peer_to_peer(dut):
    """Every downstream port writes and reads every other port and the host."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    for src in h.model.downstream_ports():
        for dst in range(h.num_ports):
            if dst == src:
                continue
            h.write(src, dst, 0x40 * dst, 64, tag=dst)
            h.read(src, dst, 0x800 + 0x40 * dst, 32, tag=0x80 + dst)
        h.log.info("port %d: queued writes and reads to %d ports", src, h.num_ports - 1)
    await h.wait_idle()
    h.log.info("delivered %d TLPs", sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_completion_latency(dut):
    """A 64-byte completion through the idle switch, first beat in to first beat out."""
    h = Harness(dut)
    await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    await h.wait_idle()
    worst = 0
    for port in (1, 8, 15):
        for segment_one in (False, True):
            # Start in segment 1 behind a 4-byte write to another port, so no ordering rule delays it
            if segment_one:
                h.write(port, 1 if port != 1 else 2, 0x3000, 4, tag=1)
            raw = T.completion(H.HOST_RID, h.port_id(port), 7 + port, bytes(range(64)))
            item = h.controllers[port].send(raw)
            seen = []
            h.controllers[0].on_receive = lambda r, c, raw=raw: seen.append(c) if r == raw else None
            await h.wait_idle()
            if seen:
                latency = seen[0] - item.first_cycle
                worst = max(worst, latency)
                h.log.info("port %d to 0, segment %d: 64-byte completion latency %d cycles",
                           port, int(segment_one), latency)
    h.log.info("idle 64-byte completion latency: worst %d cycles, target 48", worst)
    h.check(0 < worst <= 48, f"completion latency {worst} cycles exceeds 48")
    h.finish()


@cocotb.test()
async def test_registers(dut):
    """Register reset values, access rules, errors and strobes."""
    h = Harness(dut)
    await h.start(links=False)
    expected = {H.REG_ID: 0x494E5357, 0x0004: 0x00010000, H.REG_CONFIG: 0x00020410,
                H.REG_ROLE: 0x00000001, 0x0014: 0x00000001, H.REG_UPSTREAM: 0,
                H.REG_TC_VC: 0, H.REG_PLANE_ENABLE: 0xF, H.REG_PLANE_STATE: 0,
                H.REG_VC_POLICY: 0, 0x0040: 0x800, 0x0044: 0x20, 0x0048: 0x40,
                0x0050: 0x100, 0x0054: 0x40, 0x0058: 4, 0x005C: 2, 0x0060: 0x400,
                0x0064: 0x40, 0x0068: 0, 0x006C: 0x11, H.REG_EVENT_STATUS: 0,
                H.REG_ERRLOG_COUNT: 0}
    for offset, value in expected.items():
        seen = await h.reg_read(offset)
        h.check(seen == value, f"register {offset:#06x} reads {seen:#x} after reset, expected {value:#x}")
    h.log.info("%d reset values checked", len(expected))

    # Read-write fields and strobes
    await h.reg_write(0x0068, 0x12345678)
    seen = await h.reg_read(0x0068)
    h.check(seen == 0x5678, f"NOTICE_VENDOR_ID reads {seen:#x}, expected 0x5678")
    await h.reg_write(0x0068, 0x0000AB00, strb=0x2)
    seen = await h.reg_read(0x0068)
    h.check(seen == 0xAB78, f"strobed write gave {seen:#x}, expected 0xab78")
    await h.reg_write(H.REG_ID, 0)
    h.check(await h.reg_read(H.REG_ID) == 0x494E5357, "ID changed by a write")

    # Unmapped and misaligned offsets answer with an error
    for offset in (0x000C, 0x0002, 0x100C, 0x1000 + 0x20 * h.num_ports):
        await h.apb.read(offset, error_expected=True)
    h.log.info("error responses checked")

    # Statistics are counted per port
    await h.start_links()
    h.attach_agents()
    await h.configure()
    before = await h.reg_read(H.REG_STATS + 0x20 * 3)
    for i in range(10):
        h.write(3, 0, 0x100 * i, 64, tag=i)
    await h.wait_idle()
    after = await h.reg_read(H.REG_STATS + 0x20 * 3)
    h.check((after - before) % (1 << 32) == 10, f"RX_TLPS of port 3 grew by {after - before}, expected 10")
    h.finish()


@cocotb.test()
async def test_mgmt_reset_mid_traffic(dut):
    """A management reset under traffic loses nothing, and an access right after it completes."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(0x0068, 0x1AB4)
    for i in range(100):
        src = h.rng.choice(h.model.downstream_ports())
        h.write(src, 0, 0x40 * i, 128, tag=i % 256)
        h.write(0, src, 0x40 * i, 64, tag=i % 256)
    await h.cycles(40)

    # Pulse the management reset, the requester starts its access in the cycle of the release
    h.dut.i_mgmt_rst_n.value = 0
    await h.cycles(5)
    read = cocotb.start_soon(h.reg_read(0x0068))
    await h.cycles(1)
    h.dut.i_mgmt_rst_n.value = 1
    value = await read
    h.check(value == 0, f"NOTICE_VENDOR_ID reads {value:#x} after the management reset")
    h.check(await h.reg_read(H.REG_ID) == 0x494E5357, "ID wrong after the management reset")
    await h.wait_idle()
    h.log.info("management reset under traffic: %d TLPs delivered", sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_config_forwarding(dut):
    """Type 1 requests for a secondary bus leave as Type 0, deeper ones unchanged."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    for port in h.model.downstream_ports():
        target = h.secondary_bus(port) << 8
        value = await h.cfg_read(target, 0x08)
        h.check(value == 0xC0DE0008, f"port {port}: configuration read returned {value}")
        await h.cfg_write(target, 0x10, 0x12345678)
    h.log.info("Type 1 to Type 0 rewrite checked on %d ports", h.num_ports - 1)

    # A bus below the last port's secondary bus keeps Type 1
    last = h.num_ports - 1
    bridge = H.INTERNAL_BUS << 8 | last << 3
    bus = h.secondary_bus(last)
    await h.cfg_write(bridge, 0x18, (bus + 0x10) << 16 | bus << 8 | H.INTERNAL_BUS)
    await h.cfg_write(H.UPSTREAM_BUS << 8, 0x18, 0xFF << 16 | H.INTERNAL_BUS << 8 | H.UPSTREAM_BUS)
    raw = T.cfg_request(False, True, (bus + 1) << 8, 0, H.HOST_RID, tag=0x77)
    h.controllers[0].send(raw)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_messages(dut):
    """Broadcast, messages to the root and ID-routed vendor messages."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    h.controllers[0].send(T.message(T.MSG_PME_TURN_OFF, T.ROUTE_BCAST, H.HOST_RID, tag=1))
    for port in (2, 9):
        h.controllers[port].send(T.message(T.MSG_ERR_COR, T.ROUTE_TO_RC, h.port_id(port), tag=2))
    h.controllers[5].send(T.message(T.MSG_VENDOR_1, T.ROUTE_ID, h.port_id(5), tag=3,
                                    target_id=h.port_id(12), vendor_id=0x1AB4, data=bytes(8)))
    await h.wait_idle()
    h.log.info("messages delivered: %d", sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_intx_collapse(dut):
    """Two ports pulse the same collapsed pin, one behind a write burst (DR-7)."""
    h = Harness(dut)
    h.controllers[0].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    host = h.controllers[0]

    # Ports 3 and 7 both reach INTD upstream from INTA
    h.controllers[7].send(T.intx(True, 0, h.port_id(7)))
    await h.wait_idle()
    host.set_hold(("ph", "pd"), True)
    for i in range(12):
        h.write(3, 0, 0x100 * i, 256, tag=i)
    h.controllers[3].send(T.intx(True, 0, h.port_id(3)))
    await h.cycles(20)
    h.controllers[7].send(T.intx(False, 0, h.port_id(7)))
    await h.cycles(200)
    host.set_hold(("ph", "pd"), False)
    await h.wait_idle()
    h.log.info("INTD at the root: %s, sources: %s", h.scoreboard.intx_root.get(3), h.scoreboard.intx_sources)

    # Release port 3 and the wire must fall; a collapsed message has no expectation to wait for
    h.controllers[3].send(T.intx(False, 0, h.port_id(3)))
    await h.wait_idle()
    await h.cycles(200)
    h.finish()
