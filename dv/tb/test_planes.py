# Plane removal and adaptive spreading

import cocotb

from tb import harness as H
from tb.harness import Harness
from tb import regs as R
from tb.traffic import TrafficGenerator

STATE_DISABLED = 2


async def plane_states(h):
    value = await h.reg_read(H.REG_PLANE_STATE)
    return [(value >> (2 * k)) & 3 for k in range(h.num_planes)]


async def wait_disabled(h, plane, limit=4000):
    for _ in range(limit // 20):
        if (await plane_states(h))[plane] == STATE_DISABLED:
            return True
        await h.cycles(20)
    return False


@cocotb.test()
async def test_plane_disable_under_traffic(dut):
    """Each plane in turn is disabled and enabled again under traffic, losing nothing."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    generator = TrafficGenerator(h, read_chance=0.2)
    for plane in range(h.num_planes):
        generator.burst(100)
        await h.cycles(60)
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~(1 << plane))
        h.log.info("plane %d disabled under traffic", plane)
        h.check(await wait_disabled(h, plane), f"plane {plane} never reached DISABLED")
        status = await h.reg_read(H.REG_EVENT_STATUS)
        h.check(status >> plane & 1, f"PLANE_DISABLED event of plane {plane} not set")
        await h.reg_write(H.REG_EVENT_STATUS, 1 << plane)
        generator.burst(50)
        await h.cycles(100)
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes)
        states = await plane_states(h)
        h.check(states[plane] == 0, f"plane {plane} not active at once after the enable ({states})")
        await h.wait_idle()
        h.log.info("plane %d back in service, %d TLPs delivered", plane, sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_last_plane_refused(dut):
    """Disabling the last enabled plane is refused and raises an event."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(H.REG_PLANE_ENABLE, 0x1)
    for plane in range(1, h.num_planes):
        h.check(await wait_disabled(h, plane), f"plane {plane} never reached DISABLED")
    await h.reg_write(H.REG_PLANE_ENABLE, 0x0)
    await h.cycles(50)
    states = await plane_states(h)
    h.check(states[0] == 0, f"last plane left service ({states})")
    status = await h.reg_read(H.REG_EVENT_STATUS)
    h.check(status >> 4 & 1, "DISABLE_REFUSED not set")
    generator = TrafficGenerator(h, read_chance=0.2)
    generator.burst(200)
    await h.wait_idle()
    await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes)
    h.finish()


@cocotb.test()
async def test_disable_every_offset(dut):
    """A plane is disabled at every cycle offset across the binding of a TLP (DR-6)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()

    # Port 1 to 2 lands on plane (2 - 1 - 1) mod NUM_PORTS = 0 in pinned mode. At 4 ports the
    # lookups of the two writes come 16 and 17 cycles after they are queued and the enable
    # falls about 5 cycles after the wait, so the sweep runs until the fall is several cycles
    # past both lookups.
    source, target, plane = 1, 2, 0
    offsets = 24
    for offset in range(offsets):
        h.write(source, target, 0x40 * offset, 64, tag=offset)
        h.write(source, target, 0x40 * offset + 0x1000, 32, tag=0x40 + offset)
        await h.cycles(offset)
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~(1 << plane))
        h.check(await wait_disabled(h, plane, limit=2000), f"offset {offset}: plane never disabled")
        h.write(source, target, 0x40 * offset + 0x2000, 64, tag=0x80 + offset)
        await h.wait_idle()
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes)
        await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)
    h.log.info("disable at offsets 0 to %d across a bind: nothing lost", offsets - 1)
    h.finish()


@cocotb.test()
async def test_adaptive_ro_window(dut):
    """Relaxed-ordering writes overtake a stuck write on a spread domain without overflowing the window (DR-5)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(R.reg("NOTICE_VENDOR_ID"), 0x1AB4)
    await h.reg_write(H.REG_VC_POLICY, 0x1)
    await h.reg_write(R.reg("PROF_WINDOW"), 256)
    source, target = 1, 2
    background = TrafficGenerator(h, read_chance=0.0, sizes=(256,),
                                  sources=[p for p in range(h.num_ports) if p not in (source, target)],
                                  destinations=[p for p in range(h.num_ports) if p != target])
    for step in range(6):
        for i in range(100):
            ido = step >= 3
            rid = h.port_id(source) | (i % 2) if ido else None
            big = i % 25 == 0
            h.write(source, target, (0x100 * i) % 0x10000, 256 if big else 32, tag=i % 256,
                    ro=not big and not ido, ido=ido, rid=rid)
        background.burst(60)
        await h.cycles(300)
        h.log.info("step %d: %d TLPs delivered", step, sum(h.scoreboard.delivered.values()))
    await h.wait_idle()
    await h.reg_write(H.REG_VC_POLICY, 0x0)
    h.finish()
