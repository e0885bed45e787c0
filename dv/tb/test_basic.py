# Forwarding, messages and registers

import cocotb

from model import tlp as T
from tb import harness as H
from tb.harness import Harness
from tb import regs as R

VENDOR = R.reg("NOTICE_VENDOR_ID")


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
    ports = sorted({h.downstream(0), h.downstream(len(h.model.downstream_ports()) // 2), h.downstream(-1)})
    for port in ports:
        for segment_one in (False, True):
            # Start in segment 1 behind a 4-byte write to another port, so no ordering rule delays it
            if segment_one:
                other = h.downstream(0) if port != h.downstream(0) else h.downstream(1)
                h.write(port, other, 0x3000, 4, tag=1)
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
    config = 2 << 16 | h.num_planes << 8 | h.num_ports
    reset_values = {"ID": 0x494E5357, "VERSION": 0x00010000, "CONFIG": config, "ROLE": 1,
                    "ROLE_ACTIVE": 1, "UPSTREAM": 0, "TC_VC": 0, "PLANE_ENABLE": h.all_planes,
                    "PLANE_STATE": 0, "VC_POLICY": 0, "PROF_WINDOW": 0x800, "TOLERANCE": 0x10,
                    "PAIR_LIMIT": 0x40, "CONG_THRESHOLD": 0x100, "CONG_HYSTERESIS": 0x40,
                    "FLAG_THRESHOLD": 4, "FLAG_HYSTERESIS": 2, "NOTICE_INTERVAL": 0x400,
                    "NOTICE_GLOBAL_INTERVAL": 0x40, "NOTICE_VENDOR_ID": 0, "VC_WEIGHT": 0x11,
                    "EVENT_STATUS": 0, "ERRLOG_COUNT": 0}
    expected = {R.reg(name): value for name, value in reset_values.items()}
    for offset, value in expected.items():
        seen = await h.reg_read(offset)
        h.check(seen == value, f"register {offset:#06x} reads {seen:#x} after reset, expected {value:#x}")
    h.log.info("%d reset values checked", len(expected))

    # Read-write fields and strobes
    await h.reg_write(VENDOR, 0x12345678)
    seen = await h.reg_read(VENDOR)
    h.check(seen == 0x5678, f"NOTICE_VENDOR_ID reads {seen:#x}, expected 0x5678")
    await h.reg_write(VENDOR, 0x0000AB00, strb=0x2)
    seen = await h.reg_read(VENDOR)
    h.check(seen == 0xAB78, f"strobed write gave {seen:#x}, expected 0xab78")
    await h.reg_write(H.REG_ID, 0)
    h.check(await h.reg_read(H.REG_ID) == 0x494E5357, "ID changed by a write")

    # Unmapped and misaligned offsets answer with an error
    for offset in (R.reg("CONFIG") + 4, 0x0002, R.reg("STATS", 0) + 0x0C, R.reg("STATS", h.num_ports)):
        await h.apb.read(offset, error_expected=True)
    h.log.info("error responses checked")

    # Statistics are counted per port
    await h.start_links()
    h.attach_agents()
    await h.configure()
    port = h.downstream(-1)
    before = await h.reg_read(H.REG_STATS + 0x20 * port)
    for i in range(10):
        h.write(port, 0, 0x100 * i, 64, tag=i)
    await h.wait_idle()
    after = await h.reg_read(H.REG_STATS + 0x20 * port)
    h.check((after - before) % (1 << 32) == 10, f"RX_TLPS of port {port} grew by {after - before}, expected 10")
    h.finish()


@cocotb.test()
async def test_mgmt_reset_mid_traffic(dut):
    """A management reset under traffic loses nothing, and an access right after it completes."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(VENDOR, 0x1AB4)
    for i in range(100):
        src = h.rng.choice(h.model.downstream_ports())
        h.write(src, 0, 0x40 * i, 128, tag=i % 256)
        h.write(0, src, 0x40 * i, 64, tag=i % 256)
    await h.cycles(40)

    # Pulse the management reset, the requester starts its access in the cycle of the release
    h.dut.i_mgmt_rst_n.value = 0
    await h.cycles(5)
    read = cocotb.start_soon(h.reg_read(VENDOR))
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
    for port in (h.downstream(0), h.downstream(-1)):
        h.controllers[port].send(T.message(T.MSG_ERR_COR, T.ROUTE_TO_RC, h.port_id(port), tag=2))
    source, target = h.downstream(1), h.downstream(-1)
    h.controllers[source].send(T.message(T.MSG_VENDOR_1, T.ROUTE_ID, h.port_id(source), tag=3,
                                         target_id=h.port_id(target), vendor_id=0x1AB4, data=bytes(8)))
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

    # Choose source pins that both swizzle to one upstream pin
    busy, quiet = h.downstream(-1), h.downstream(-2)
    busy_pin = 0
    root_pin = h.model.intx_upstream_pin(busy, busy_pin)
    quiet_pin = (root_pin - quiet) % 4
    h.log.info("ports %d and %d share upstream pin %d", busy, quiet, root_pin)
    h.controllers[quiet].send(T.intx(True, quiet_pin, h.port_id(quiet)))
    await h.wait_idle()
    host.set_hold(("ph", "pd"), True)
    for i in range(12):
        h.write(busy, 0, 0x100 * i, 256, tag=i)
    h.controllers[busy].send(T.intx(True, busy_pin, h.port_id(busy)))
    await h.cycles(20)
    h.controllers[quiet].send(T.intx(False, quiet_pin, h.port_id(quiet)))
    await h.cycles(200)
    host.set_hold(("ph", "pd"), False)
    await h.wait_idle()
    h.log.info("pin %d at the root: %s, sources: %s", root_pin, h.scoreboard.intx_root.get(root_pin),
               h.scoreboard.intx_sources)

    # Release the busy port and the wire must fall; a collapsed message has no expectation to wait for
    h.controllers[busy].send(T.intx(False, busy_pin, h.port_id(busy)))
    await h.wait_idle()
    await h.cycles(200)
    h.finish()
