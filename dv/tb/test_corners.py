# Corner cases of spreading, plans and sequence numbers

import cocotb

from model import tlp as T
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


CREDIT_TYPES = ("ph", "pd", "nph", "npd")


def primary_plane(h, ingress, egress):
    """The plane of a pinned domain with IDO clear, from the balancer's bucket mapping."""
    return ((egress - ingress - 1) % h.num_ports) % h.num_planes


async def wait_blocked(h, ports, rounds=20, limit=4000):
    """Wait until every port has stayed out of ingress credits for a number of checks in a row."""
    steady = {p: 0 for p in ports}
    for _ in range(limit // 10):
        await h.cycles(10)
        for port in ports:
            steady[port] = steady[port] + 1 if h.controllers[port].blocked is not None else 0
        if all(count >= rounds for count in steady.values()):
            return True
    return False


async def egress_link_down_in_reorder_buffer(dut, window=None):
    h = Harness(dut)
    target = h.downstream(-1)
    partner = h.controllers[target]
    for ctype in CREDIT_TYPES:
        partner.partner_init[ctype] = 0
    partner.set_hold(CREDIT_TYPES, True)
    await h.start()
    h.attach_agents()
    await h.configure()
    if window:
        await adaptive(h, window)

    # One source per primary plane toward the target, the remaining ports carry background
    sources = []
    for port in range(h.num_ports):
        if port != target and primary_plane(h, port, target) not in [primary_plane(h, s, target) for s in sources]:
            sources.append(port)
    others = [p for p in range(h.num_ports) if p not in sources and p != target]
    h.log.info("sources %s send to port %d on planes %s, background from %s", sources, target,
               [primary_plane(h, p, target) for p in sources], others)
    h.check(len(sources) > 1 and others, "too few ports for sources on two planes and a background")

    # Sources send only to the target, the first a hot domain with IDO writes that hash to other buckets
    h.watchdog_paused = True
    hot_domain(h, sources[0], target, 160, start_tag=0, read_every=6)
    for port in sources[1:]:
        for i in range(80):
            if i % 4 == 3:
                h.read(port, target, 0x200 * i, 16, tag=i)
            else:
                h.write(port, target, 0x200 * i, 256, tag=i)
    background = TrafficGenerator(h, read_chance=0.2, sizes=(64, 256), sources=others,
                                  destinations=[p for p in range(h.num_ports) if p != target])
    background.burst(40)

    # A source that stays out of credits holds target TLPs in its ingress buffer. Its stream head
    # is then refused only for a full floor or a full window, so the source has TLPs in the
    # target's reorder buffer, and the sources reach it over different planes.
    delivered = lambda: sum(h.scoreboard.delivered[p] for p in range(h.num_ports) if p != target)
    before = delivered()
    h.check(await wait_blocked(h, sources), f"sources {sources} did not stay out of ingress credits")
    await h.cycles(1000)
    h.check(partner.received_tlps == 0, "the target received TLPs with no credits")
    h.check(all(h.controllers[p].blocked is not None for p in sources), "a source got credits back")
    h.check(delivered() > before, "no background TLP reached the other ports while the target was held")
    h.log.info("every source out of credits for 1000 cycles with the target held, %d background TLPs delivered",
               delivered() - before)

    # Drop the link and expect UR for every discarded read, with the other ports still busy
    before = delivered()
    partner.drop_link(strict=True)
    h.log.info("link of port %d down at cycle %d", target, h.cycle)
    background.burst(60)
    for port in others:
        h.read(port, target, 0x8000, 16, tag=0xC0)
    h.watchdog_paused = False
    await h.wait_idle()
    after = delivered() - before
    h.check(after > 0, "no TLP reached the other ports after the link fell")
    discarded = h.scoreboard.discarded
    h.log.info("discarded at the fall: %d posted, %d non-posted; completions and messages from the switch %d; "
               "%d TLPs to other ports after the fall", discarded[T.CLS_P], discarded[T.CLS_NP],
               len(h.scoreboard.generated), after)
    h.check(discarded[T.CLS_NP] > 0, "no read was waiting for the target when its link fell")

    # The link returns and carries new traffic
    partner.set_hold(CREDIT_TYPES, False)
    for ctype in CREDIT_TYPES:
        partner.partner_init[ctype] = 64
    await partner.start_link()
    for port in sources:
        for i in range(8):
            h.write(port, target, 0x300 * i, 128, tag=0xD0 + i)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_egress_link_down_in_reorder_buffer(dut):
    """An egress link falls with writes and reads of several sources and planes in its reorder buffer."""
    await egress_link_down_in_reorder_buffer(dut)


@cocotb.test()
async def test_egress_link_down_adaptive(dut):
    """The same fall in adaptive mode, with the hot domain spread while the target's buffers fill."""
    await egress_link_down_in_reorder_buffer(dut, window=128)
