# Corner cases of spreading, plans and sequence numbers

import cocotb

from tb import harness as H
from tb import regs as R
from tb.harness import Harness
from tb.traffic import TrafficGenerator

STATE_DISABLED = 2
ADAPTIVE_VC0 = 0x1


async def adaptive(h, window):
    await h.reg_write(R.reg("NOTICE_VENDOR_ID"), 0x1AB4)
    await h.reg_write(R.reg("PROF_WINDOW"), window)
    await h.reg_write(H.REG_VC_POLICY, ADAPTIVE_VC0)
    h.log.info("VC0 adaptive, profiler window %d cycles", window)


def hot_domain(h, src, dst, count, start_tag=0, read_every=0, rids=4):
    """Posted writes of one domain with RO and IDO among them, and reads every so often."""
    rng = h.rng
    for i in range(count):
        tag = (start_tag + i) % 256
        offset = (0x40 * i) % 0x100000
        if read_every and i % read_every == read_every - 1:
            h.read(src, dst, offset, 16, tag=tag)
            continue
        choice = rng.random()
        ro = choice < 0.15
        ido = 0.15 <= choice < 0.35
        rid = h.port_id(src) | rng.randrange(rids) if ido else None
        h.write(src, dst, offset, rng.choice([4, 16, 64, 128, 256]), tag=tag, ro=ro, ido=ido, rid=rid)


async def plane_state(h, plane):
    value = await h.reg_read(H.REG_PLANE_STATE)
    return (value >> (2 * plane)) & 3


async def wait_disabled(h, plane, limit=8000):
    for _ in range(limit // 20):
        if await plane_state(h, plane) == STATE_DISABLED:
            return True
        await h.cycles(20)
    return False


@cocotb.test()
async def test_disable_plane_under_spread_hot_domain(dut):
    """Each plane is disabled while a hot domain is spread across the planes, with reads held."""
    h = Harness(dut)
    src, dst = h.pick_ports(0, 1)
    h.controllers[dst].partner_init["nph"] = 0
    h.controllers[dst].partner_init["npd"] = 0
    await h.start()
    h.attach_agents()
    await h.configure()
    await adaptive(h, 256)
    h.backpressure(ready=(1.0, 0.8))
    others = [p for p in range(h.num_ports) if p not in (src, dst)]
    background = TrafficGenerator(h, read_chance=0.1, sizes=(64, 256), sources=others,
                                  destinations=[p for p in range(h.num_ports) if p != dst])
    h.watchdog_paused = True
    for plane in range(h.num_planes):
        # Let the planner spread the hot domain over at least two windows
        hot_domain(h, src, dst, 300, start_tag=plane * 64, read_every=25)
        background.burst(60)
        await h.cycles(700)
        before = h.scoreboard.delivered[dst]
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~(1 << plane))
        h.log.info("plane %d disabled with the hot domain from port %d to %d in flight", plane, src, dst)
        hot_domain(h, src, dst, 150, start_tag=plane * 64 + 32)
        h.check(await wait_disabled(h, plane), f"plane {plane} never reached DISABLED")
        await h.cycles(600)
        moved = h.scoreboard.delivered[dst] - before
        h.check(moved > 0, f"no posted TLP reached port {dst} while its reads were held")
        h.log.info("plane %d disabled; %d TLPs reached port %d with its reads held", plane, moved, dst)
        await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes)
        await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)

    # Every posted TLP reaches the egress while its reads are still held
    def posted_waiting():
        return [e for e in h.scoreboard.missing() if f"to {dst}:" in e and " P " in e]
    for _ in range(100):
        await h.cycles(200)
        if h.controllers[src].idle and not posted_waiting():
            break
    waiting = posted_waiting()
    h.check(not waiting, f"{len(waiting)} posted TLPs held behind reads, first: {waiting[:1]}")
    h.log.info("every posted TLP for port %d delivered with its reads held", dst)
    h.watchdog_paused = False
    h.controllers[dst].grant("nph", 0, 128)
    h.controllers[dst].grant("npd", 0, 128)
    await h.wait_idle(limit=100000)
    h.log.info("spread hot domain with planes disabled in turn: %d TLPs delivered",
               sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_new_plan_with_tlps_in_flight(dut):
    """Plans change every short window while the hot domain moves and its TLPs are still crossing."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await adaptive(h, 128)
    src = h.downstream(0)
    targets = [p for p in range(h.num_ports) if p != src]
    for port in targets:
        h.controllers[port].ready_chance = 0.6
        h.controllers[port].release_delay = 30
    background = TrafficGenerator(h, read_chance=0.2, sizes=(32, 128),
                                  sources=[p for p in range(h.num_ports) if p != src])
    for step in range(12):
        dst = targets[step % len(targets)]
        hot_domain(h, src, dst, 120, start_tag=step * 16, read_every=20)
        background.burst(30)
        await h.cycles(160)
        h.log.info("window %d: hot domain %d to %d, %d TLPs delivered so far", step, src, dst,
                   sum(h.scoreboard.delivered.values()))
    await h.wait_idle(limit=150000)
    h.finish()


@cocotb.test()
async def test_sequence_wrap_in_spread_domain(dut):
    """More than 4,096 posted TLPs of one spread domain, with RO, IDO, reads and completions among them."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await adaptive(h, 256)
    h.backpressure(ready=(1.0, 0.8))
    src, dst = h.pick_ports(0, 1)
    writes = 0
    domain = lambda: sum(1 for i, e, _, _ in h.scoreboard.latencies if i == src and e == dst)
    others = [p for p in range(h.num_ports) if p not in (src, dst)]
    background = TrafficGenerator(h, read_chance=0.1, sizes=(64, 256), sources=others)
    for block in range(11):
        hot_domain(h, src, dst, 400, start_tag=block * 8, read_every=40)
        writes += 400 - 10

        # Reads from the destination draw completions into the same domain
        for i in range(8):
            h.read(dst, src, 0x100 * i, 64, tag=0x80 + (block * 8 + i) % 64)
        background.burst(20)
        while len(h.controllers[src].queue) > 100:
            await h.cycles(100)
        h.log.info("block %d: %d TLPs of the domain from port %d to %d delivered", block, domain(), src, dst)
    await h.wait_idle(limit=150000)
    total = domain()
    h.log.info("domain %d to %d: %d TLPs delivered in order, %d of them posted", src, dst, total, writes)
    h.check(writes > 4096, f"only {writes} posted TLPs sent, the sequence numbers did not wrap")
    h.finish()
