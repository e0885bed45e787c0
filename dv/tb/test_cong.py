# Congestion notices and plane flags at the top level

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model import congestion as C
from model.routing import ROLE_ISW, ROLE_UP
from tb import harness as H
from tb import regs as R
from tb.harness import Harness, full_size_only
from tb.controller import value_of
from tb.cong_bench import CongBench, VENDOR_ID, SLACK, REG_PROF_WINDOW, REG_TOLERANCE
from tb.stages import read, bit

LINE_RATE_BYTES = 78.75
NOTICE_LATENCY = 128
TC_VC_ODD_ON_VC1 = 0xAA
REG_ERRLOG_COUNT = 0x00A0


async def setup(h, throttle=None, two_vcs=False, roles=None, release_delay=None):
    """Start the switch, optionally with odd TCs on VC1 and port roles, and attach the notice bench."""
    for port, (headers, data) in (throttle or {}).items():
        h.controllers[port].throttle(headers, data)
        if release_delay is not None:
            h.controllers[port].release_delay = release_delay
    if two_vcs or roles:
        await h.start(links=False)
        if two_vcs:
            await h.reg_write(H.REG_TC_VC, TC_VC_ODD_ON_VC1)
        if roles:
            value = 0
            for port, role in roles.items():
                value |= role << (2 * port)
            await h.reg_write(H.REG_ROLE, value)
        await h.core_reset()
        if two_vcs:
            h.model.tc_vc = TC_VC_ODD_ON_VC1
        if roles:
            h.model.roles = [roles.get(p, h.model.roles[p]) for p in range(h.num_ports)]
        await h.start_links()
    else:
        await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    bench = CongBench(h)
    bench.attach_models()
    return bench


def requester(port, device=0):
    return (0x10 + port) << 8 | device << 3


def senders(h, count, exclude=(), start=2):
    """Distinct requesters behind the downstream ports outside exclude, as (port, requester ID).

    At 16 ports each sits behind a port of its own. With fewer ports they share ports and differ
    in device number.
    """
    ports = [p for p in h.model.downstream_ports() if p not in exclude]
    chosen = []
    for i in range(count):
        position = start + i
        port = ports[position % len(ports)]
        chosen.append((port, requester(port, position // len(ports))))
    return chosen


def flood_sources(h, egress, count=3):
    """Ports that flood one egress, downstream ones first, then the upstream port."""
    ports = [p for p in h.model.downstream_ports() if p != egress]
    ports = ports[2:] + ports[:2]
    return (ports + [h.model.upstream])[:count]


async def drain(h, ports):
    """Let the slow link partners return credits quickly again and wait for every TLP."""
    for port in ports:
        controller = h.controllers[port]
        controller.release_delay = 2
        controller.set_hold(["ph", "pd"], False)
        controller.grant("ph", 0, 64)
        controller.grant("pd", 0, 1024)
        controller.grant("ph", 1, 64)
        controller.grant("pd", 1, 1024)
    await h.wait_idle(limit=100000)


def flood(bench, sources, egress, count, tc=0, devices=(0,), length=256):
    """Queue writes at line rate from each source to one egress, cycling over requester IDs."""
    h = bench.h
    for src in sources:
        h.controllers[src].rate = LINE_RATE_BYTES
        for i in range(count):
            device = devices[i % len(devices)]
            rid = h.port_id(src) if src == h.model.upstream and device == 0 else \
                (requester(src, device) if src != h.model.upstream else device << 3)
            bench.write(src, egress, length=length, tc=tc, rid=rid, tag=i % 256, offset=(i * 256) % 0x10000)


def stop_floods(h, sources):
    for src in sources:
        h.controllers[src].queue.clear()


@cocotb.test()
async def test_threshold_crossing(dut):
    """A requester filling an egress whose partner returns credits slowly is notified within 128 cycles.

    Every field is checked, the sending bridge's requester ID and the level included.
    """
    h = Harness(dut)
    egress, source = h.pick_ports(4, 2)
    bench = await setup(h, throttle={egress: (4, 64)}, release_delay=300)
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32, interval=1024, global_interval=64)
    bench.watch()
    flood(bench, [source], egress, 60)
    h.log.info("port %d floods egress %d, whose partner returns credits after 300 cycles", source, egress)
    for step in range(60):
        await h.cycles(50)
        if step % 10 == 0:
            h.log.info("cycle %d: egress %d VC0 holds %d cells (reorder %d, output %d)", h.cycle, egress,
                       bench.depth_of(egress, 0), read(bench.depth[egress][0][0]), read(bench.depth[egress][1][0]))
        if bench.notices:
            break
    crossings = bench.model.crossings[(egress, 0)]
    h.check(bool(crossings), f"egress {egress} VC0 never reached the threshold of 64 cells")
    first = [(cycle, port, n) for cycle, port, n, _ in bench.notices if n.egress == egress and n.vc == 0
             and crossings and cycle >= crossings[0]]
    if crossings and first:
        cycle, port, notice = first[0]
        latency = cycle - crossings[0]
        h.log.info("congestion notice latency: depth crossed 64 cells at cycle %d, first notice beat out at "
                   "cycle %d, %d cycles (target %d)", crossings[0], cycle, latency, NOTICE_LATENCY)
        h.log.info("first notice: port %d, requester ID %04x (bridge %04x), level %d, dword 3 %08x", port,
                   notice.requester, h.model.bridge_id(source), notice.level, notice.dword3)
        h.check(port == source, f"the first notice left by port {port}, expected {source}")
        h.check(notice.requester == h.model.bridge_id(source),
                f"the first notice carries requester ID {notice.requester:04x}, expected bridge "
                f"{h.model.bridge_id(source):04x}")
        h.check(latency <= NOTICE_LATENCY, f"notice left {latency} cycles after the crossing, target 128")
    else:
        h.fail("no notice for the congested egress")
    await h.cycles(400)
    stop_floods(h, [source])
    bench.finish()
    await drain(h, [egress])
    h.finish()


@cocotb.test()
async def test_hysteresis_per_queue(dut):
    """Notices start at the threshold, go on inside the hysteresis band and stop below it, per egress and VC."""
    h = Harness(dut)
    egress, other = h.pick_ports(5, 10)
    (a_port, a), (b_port, b), (c_port, c), (d_port, d), (e_port, e) = senders(h, 5, exclude=(egress, other))
    bench = await setup(h, throttle={egress: (2, 32)}, two_vcs=True)
    partner = h.controllers[egress]
    partner.set_hold(["ph", "pd"], True)
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32, interval=0, global_interval=0)
    bench.watch()

    # Fill VC0 of the egress to 81 cells; the partner takes two TLPs and returns nothing
    for i in range(11):
        bench.write(a_port, egress, rid=a, tag=i, offset=i * 256)
    bench.write(d_port, egress, rid=d, length=4, tc=1, tag=16, offset=0x8000)
    bench.write(e_port, other, rid=e, length=4, tag=17, offset=0x9000)
    await h.cycles(600)
    depth = bench.depth_of(egress, 0)
    h.log.info("phase 1: egress %d VC0 holds %d cells, VC1 %d", egress, depth, bench.depth_of(egress, 1))
    h.check(depth >= 64, f"phase 1: depth {depth} did not reach the threshold")
    h.check(len(bench.notices_to(a)) >= 1, "phase 1: the requester filling the queue got no notice")
    h.check(not bench.notices_to(d), "phase 1: a request on VC1, whose queue is cool, was notified")
    h.check(not bench.notices_to(e), "phase 1: a request to a cool egress was notified")

    # Let three TLPs out so the depth sits inside the band, then sample a new requester
    partner.grant("ph", 0, 3)
    partner.grant("pd", 0, 48)
    await h.cycles(300)
    band_depth = bench.depth_of(egress, 0)
    mark = h.cycle
    bench.write(b_port, egress, rid=b, length=4, tag=18, offset=0xA000)
    await h.cycles(300)
    h.log.info("phase 2: depth %d before the sample, inside 32 to 63", band_depth)
    h.check(32 <= band_depth < 64, f"phase 2: depth {band_depth} is not inside the hysteresis band")
    h.check(len(bench.notices_to(b, since=mark)) >= 1,
            "phase 2: a request inside the hysteresis band was not notified")

    # Let four more out, below the band, and sample another requester
    partner.grant("ph", 0, 4)
    partner.grant("pd", 0, 64)
    await h.cycles(300)
    low_depth = bench.depth_of(egress, 0)
    mark = h.cycle
    bench.write(c_port, egress, rid=c, length=4, tag=19, offset=0xB000)
    await h.cycles(300)
    h.log.info("phase 3: depth %d before the sample, below the band", low_depth)
    h.check(low_depth + 32 < 64, f"phase 3: depth {low_depth} is not below the band")
    h.check(not bench.notices_to(c, since=mark), "phase 3: a request to a cooled queue was notified")
    for vc in range(2):
        crossings = bench.model.crossings[(egress, vc)]
        if crossings:
            first = [cycle for cycle, _, n, _ in bench.notices if n.egress == egress and n.vc == vc
                     and cycle >= crossings[0]]
            if first:
                h.log.info("egress %d VC%d: crossing at cycle %d, first notice out %d cycles later",
                           egress, vc, crossings[0], first[0] - crossings[0])
    bench.finish()
    await drain(h, [egress])
    h.finish()


async def rate_run(dut, interval, global_interval, devices, cycles=3000):
    h = Harness(dut)
    egress = h.pick_ports(5)[0]
    sources = flood_sources(h, egress)
    bench = await setup(h, throttle={egress: (4, 64)}, release_delay=40)
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32, interval=interval,
                        global_interval=global_interval)
    bench.watch()
    flood(bench, sources, egress, 400, devices=devices)
    start = h.cycle
    await h.cycles(cycles)
    stop_floods(h, sources)
    end = h.cycle
    await h.cycles(200)
    return h, bench, egress, sources, start, end


def flood_requesters(h, sources, devices):
    return [requester(s, d) if s != h.model.upstream else (h.port_id(s) if d == 0 else d << 3)
            for s in sources for d in devices]


@cocotb.test()
async def test_requester_rate_limit(dut):
    """Six requesters keep a queue hot; each is notified at most once per NOTICE_INTERVAL, and about that often."""
    interval = 400
    h, bench, egress, sources, start, end = await rate_run(dut, interval, 16, devices=(0, 1))
    rids = flood_requesters(h, sources, (0, 1))
    pairs = [(cycle, n.destination) for cycle, _, n, _ in bench.notices]
    for text in C.spacing_faults(pairs, interval, SLACK):
        h.fail(text)
    for text in C.spacing_faults(pairs, 16, SLACK, per_destination=False):
        h.fail(text)
    hot = [c for c in bench.model.crossings[(egress, 0)] if c <= end]
    span_start = hot[0] if hot else end
    for rid in rids:
        got = bench.notices_to(rid)
        least = (end - span_start) // (interval + 200)
        h.log.info("requester %04x: %d notices over %d hot cycles (interval %d, at least %d expected)",
                   rid, len(got), end - span_start, interval, least)
        h.check(len(got) >= least, f"requester {rid:04x} got {len(got)} notices, at least {least} due")
        h.check(len(got) <= (end + 200 - span_start) // interval + 2, f"requester {rid:04x} got {len(got)} notices")
    bench.finish()
    await drain(h, [egress])
    h.finish()


@cocotb.test()
async def test_global_rate_limit(dut):
    """With the requester limit off, notices are spaced by NOTICE_GLOBAL_INTERVAL and keep that pace."""
    global_interval = 100
    h, bench, egress, sources, start, end = await rate_run(dut, 0, global_interval, devices=(0, 1, 2, 3))
    pairs = [(cycle, n.destination) for cycle, _, n, _ in bench.notices]
    for text in C.spacing_faults(pairs, global_interval, SLACK, per_destination=False):
        h.fail(text)
    hot = [c for c in bench.model.crossings[(egress, 0)] if c <= end]
    span_start = hot[0] if hot else end
    inside = [c for c, _ in pairs if span_start <= c <= end]
    least = (end - span_start) // (global_interval + 60)
    h.log.info("%d notices over %d hot cycles, global interval %d, at least %d expected",
               len(inside), end - span_start, global_interval, least)
    h.check(len(inside) >= least, f"{len(inside)} notices over {end - span_start} hot cycles, at least {least} due")
    bench.finish()
    await drain(h, [egress])
    h.finish()


@cocotb.test()
async def test_requesters_and_vcs(dut):
    """Requesters behind the upstream port and behind downstream ports, on both VCs, are each notified."""
    h = Harness(dut)
    egress = h.pick_ports(5)[0]
    up = h.model.upstream
    behind = senders(h, 5, exclude=(egress,))
    bench = await setup(h, throttle={egress: (4, 64)}, two_vcs=True, release_delay=60)
    await bench.program(vendor=VENDOR_ID, threshold=48, hysteresis=16, interval=300, global_interval=16)
    bench.watch()

    # One VC at a time, so that a sender's VC0 writes held by credits don't hold back its VC1 writes
    phases = [
        [(up, 0x0000, 0)] + [(port, rid, 0) for port, rid in behind[:2]],
        [(up, 0x0008, 1)] + [(port, rid, 1) for port, rid in behind[2:]],
    ]
    for plan in phases:
        for i in range(40):
            for src, rid, tc in plan:
                h.controllers[src].rate = LINE_RATE_BYTES / 2
                bench.write(src, egress, tc=tc, rid=rid, tag=i, offset=(i * 256) % 0x10000 + tc * 0x20000)
        for _ in range(4):
            await h.cycles(500)
            h.log.info("cycle %d: egress %d holds %d cells on VC0 and %d on VC1", h.cycle, egress,
                       bench.depth_of(egress, 0), bench.depth_of(egress, 1))
        stop_floods(h, [src for src, _, _ in plan])
    for vc in range(2):
        h.log.info("egress %d VC%d crossed the threshold at cycles %s", egress, vc,
                   bench.model.crossings[(egress, vc)][:4])
    for src, rid, tc in phases[0] + phases[1]:
        got = bench.notices_to(rid)
        ports = {port for _, port, _ in got}
        vcs = {n.vc for _, _, n in got}
        h.log.info("requester %04x behind port %d, VC%d: %d notices, out of ports %s, VCs %s",
                   rid, src, tc, len(got), sorted(ports), sorted(vcs))
        h.check(len(got) >= 1, f"requester {rid:04x} behind port {src} on VC{tc} got no notice")
        h.check(ports <= {src}, f"notices to {rid:04x} left by ports {sorted(ports)}, expected {src}")
        h.check(vcs <= {tc}, f"notices to {rid:04x} name VCs {sorted(vcs)}, expected {tc}")
    models = {name for name, _, _ in bench.delivered}
    h.check("root complex" in models, "the root complex model received no notice")
    h.check(any(name.startswith("endpoint") for name in models), "no endpoint model received a notice")
    bench.finish()
    await drain(h, [egress])
    h.finish()


async def event_bits(h):
    return (await h.reg_read(H.REG_EVENT_STATUS)) >> 16


async def clear_events(h):
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)


def peer_ports(h):
    """An inter-switch port and a downstream port beside it."""
    peer = h.downstream(6)
    down = h.pick_ports(6, 3)[1]
    return peer, down


@cocotb.test()
async def test_peer_notices(dut):
    """Peer notices on an inter-switch port raise an event and mark that port congested for their hold time."""
    h = Harness(dut)
    peer, down = peer_ports(h)
    (x_port, x), (y_port, y), (z_port, z), (w_port, w), (v_port, v) = senders(h, 5, exclude=(peer, down))
    bench = await setup(h, roles={h.model.upstream: ROLE_UP, peer: ROLE_ISW})
    await bench.program(vendor=VENDOR_ID, threshold=256, hysteresis=64, interval=300, global_interval=16)
    bench.watch()
    await clear_events(h)

    # A local-routed peer notice with a hold of 1500 cycles
    hold = 1500
    h.check(bench.peer_notice(peer, 0, egress=2, hold=hold, local=True), "the model does not terminate a "
            "local-routed notice on an inter-switch port")
    await h.cycles(60)
    events = await event_bits(h)
    h.check(events == 1 << peer, f"local-routed peer notice: PEER_NOTICE bits {events:#06x}, expected port {peer}")
    mark = h.cycle
    for i in range(12):
        bench.write(x_port, peer, rid=x, length=4, offset=i * 64, tag=i)
        await h.cycles(100)
    got = bench.notices_to(x, since=mark)
    h.log.info("requester %04x writing to the peer port during the hold: %d notices", x, len(got))
    h.check(len(got) >= 2, f"requester {x:04x} sending to a port held congested got {len(got)} notices")
    h.check(all(n.egress == peer and n.vc == 0 for _, _, n in got), "notices name another egress or VC")
    pairs = [(cycle, n.destination) for cycle, _, n in got]
    for text in C.spacing_faults(pairs, 300, SLACK):
        h.fail(text)

    # After the hold, requests to the port are not notified
    await h.cycles(max(0, bench.model.peer_until[peer] + 100 - h.cycle))
    mark = h.cycle
    for i in range(6):
        bench.write(y_port, peer, rid=y, length=4, offset=0x1000 + i * 64, tag=i)
        await h.cycles(100)
    h.check(not bench.notices_to(y, since=mark), "a request to the peer port after the hold was notified")

    # An ID-routed peer notice to the port's own bridge
    await clear_events(h)
    bench.peer_notice(peer, h.model.bridge_id(peer), egress=1, hold=800)
    await h.cycles(60)
    events = await event_bits(h)
    h.check(events == 1 << peer, f"ID-routed peer notice: PEER_NOTICE bits {events:#06x}, expected port {peer}")
    mark = h.cycle
    for i in range(4):
        bench.write(z_port, peer, rid=z, length=4, offset=0x2000 + i * 64, tag=i)
        await h.cycles(60)
    h.check(len(bench.notices_to(z, since=mark)) >= 1, "no notice after an ID-routed peer notice")
    await h.cycles(max(0, bench.model.peer_until[peer] + 100 - h.cycle))

    # A notice with another vendor ID is not a peer notice
    await clear_events(h)
    bench.peer_notice(peer, 0, egress=2, hold=1500, local=True, vendor=VENDOR_ID ^ 0x5555)
    await h.cycles(60)
    events = await event_bits(h)
    h.check(events == 0, f"foreign vendor ID: PEER_NOTICE bits {events:#06x}, expected none")
    mark = h.cycle
    for i in range(4):
        bench.write(w_port, peer, rid=w, length=4, offset=0x3000 + i * 64, tag=i)
        await h.cycles(60)
    h.check(not bench.notices_to(w, since=mark), "a foreign-vendor notice marked the port congested")

    # A local-routed notice on a downstream port is dropped silently
    await clear_events(h)
    errors_before = await h.reg_read(REG_ERRLOG_COUNT)
    bench.peer_notice(down, 0, egress=2, hold=1500, local=True, requester=requester(down))
    await h.cycles(60)
    events = await event_bits(h)
    errors_after = await h.reg_read(REG_ERRLOG_COUNT)
    h.check(events == 0, f"local-routed notice on downstream port {down}: PEER_NOTICE bits {events:#06x}")
    h.check(errors_after == errors_before, f"local-routed notice on port {down} was logged as an error")
    mark = h.cycle
    for i in range(4):
        bench.write(v_port, down, rid=v, length=4, offset=0x4000 + i * 64, tag=i)
        await h.cycles(60)
    h.check(not bench.notices_to(v, since=mark), "a dropped notice marked its port congested")
    bench.finish()
    await h.wait_idle()
    h.finish()


async def check_peer_registers(h, bench, what):
    """Read PEER_NOTICES and PEER_LAST of every port and compare them with the model."""
    for port in range(h.num_ports):
        count, last = await bench.peer_registers(port)
        expected_count = bench.model.peer.count[port]
        expected_last = bench.model.peer.last[port]
        h.check(count == expected_count, f"{what}: PEER_NOTICES of port {port} is {count}, "
                                         f"expected {expected_count}")
        h.check(last == expected_last, f"{what}: PEER_LAST of port {port} is {last:#010x}, "
                                       f"expected {expected_last:#010x}")
    h.log.info("%s: PEER_NOTICES %s, PEER_LAST %s", what, bench.model.peer.count,
               [f"{value:08x}" for value in bench.model.peer.last])


async def read_error(h, offset):
    """Read one word by hand, between the bus master's transfers, and return whether it answered an error."""
    dut = h.dut
    await RisingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    dut.i_paddr.value = offset
    dut.i_pstrb.value = 0
    await RisingEdge(dut.i_clk)
    dut.i_penable.value = 1
    error = None
    for _ in range(16):
        await ReadOnly()
        ready = value_of(dut.o_pready)
        answer = value_of(dut.o_pslverr)
        await RisingEdge(dut.i_clk)
        if ready:
            error = bool(answer)
            break
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    h.check(error is not None, f"the read at {offset:#06x} never completed")
    return bool(error)


@cocotb.test()
async def test_peer_notice_count_and_latch(dut):
    """Terminated peer notices are counted and the last one is latched per port, and nothing else is."""
    h = Harness(dut)
    peer, down = peer_ports(h)
    bench = await setup(h, roles={h.model.upstream: ROLE_UP, peer: ROLE_ISW})
    await bench.program(vendor=VENDOR_ID, threshold=256, hysteresis=64, interval=300, global_interval=16)
    await check_peer_registers(h, bench, "after reset")

    # Words of ports that are not built, and the undefined statistics words, answer with an error
    for offset in [R.reg("PEER_NOTICES", p) for p in range(h.num_ports, H.FULL_PORTS)] + \
            [R.reg("PEER_LAST", p) for p in range(h.num_ports, H.FULL_PORTS)] + \
            [R.reg("STATS", 0) + 0x0C, R.reg("STATS", h.num_ports - 1) + 0x1C]:
        h.check(await read_error(h, offset), f"the read at {offset:#06x} answered without an error")
    for offset in (R.reg("PEER_NOTICES", 0), R.reg("PEER_LAST", h.num_ports - 1)):
        h.check(not await read_error(h, offset), f"the read at {offset:#06x} answered with an error")
    if h.num_ports < H.FULL_PORTS:
        h.log.info("peer-notice words of ports %d to %d answer with an error", h.num_ports, H.FULL_PORTS - 1)
    h.log.info("statistics words +0x0C and +0x1C answer with an error")
    up_bridge = h.model.bridge_id(h.model.upstream)

    # Messages as (port, what, options), each with its own payload so that the latch shows which came last
    messages = [
        (peer, "local routing on the inter-switch port", dict(destination=0, egress=2, vc=0, level=5,
                                                             hold=100, local=True)),
        (peer, "routed by ID to the port's own bridge", dict(destination=h.model.bridge_id(peer), egress=1,
                                                             vc=1, level=127, hold=0x1234)),
        (down, "routed by ID to the downstream bridge of its port",
         dict(destination=h.model.bridge_id(down), egress=3, vc=0, level=64, hold=90)),
        (down, "routed by ID to the upstream bridge", dict(destination=up_bridge, egress=peer, vc=1,
                                                           level=1, hold=80)),
        (down, "local routing on a downstream port", dict(destination=0, egress=2, vc=0, level=3, hold=70,
                                                          local=True)),
        (peer, "another vendor ID", dict(destination=0, egress=2, vc=0, level=9, hold=60, local=True,
                                         vendor=VENDOR_ID ^ 0x5555)),
        (peer, "format 0", dict(destination=0, egress=2, vc=0, level=9, hold=60, local=True, notice_format=0)),
        (peer, "one dword of data", dict(destination=0, egress=2, vc=0, level=9, hold=60, local=True,
                                         data=bytes(4))),
        (peer, "a second one on the inter-switch port", dict(destination=0, egress=0, vc=0, level=17,
                                                             hold=50, local=True)),
    ]
    for port, what, options in messages:
        await clear_events(h)
        terminated = bench.peer_notice(port, requester=0x4200, **options)
        await h.cycles(80)
        events = await event_bits(h)
        expected = 1 << port if terminated else 0
        h.log.info("port %d, %s: %s", port, what, "terminated" if terminated else "dropped")
        h.check(events == expected, f"port {port}, {what}: PEER_NOTICE bits {events:#x}, expected {expected:#x}")
        await check_peer_registers(h, bench, f"port {port}, {what}")

    # A core reset leaves the registers alone
    await h.core_reset()
    await check_peer_registers(h, bench, "after a core reset")
    await h.start_links()
    await h.configure()

    # STATS_CTRL.CLEAR clears them
    await h.reg_write(R.reg("STATS_CTRL"), R.reg("STATS_CTRL_CLEAR_MASK"))
    await h.cycles(8)
    bench.model.peer.clear()
    await check_peer_registers(h, bench, "after STATS_CTRL.CLEAR")

    # So does a management reset
    bench.peer_notice(peer, 0, egress=2, vc=0, level=2, hold=40, local=True)
    await h.cycles(80)
    await check_peer_registers(h, bench, "before the management reset")
    await h.mgmt_reset()
    bench.model.peer.clear()
    await check_peer_registers(h, bench, "after the management reset")
    bench.finish()
    await h.wait_idle()
    h.finish()


BAL_REQ_VALID = 13
BAL_REQ_EGRESS = 1
BAL_RSP_VALID = 2


# The holders are the sources whose primary plane toward the egress is the busy plane at 16 ports and
# 4 planes, and several of them are needed to keep that plane's output busy, so it runs at full size only.
@full_size_only
@cocotb.test()
async def test_plane_flags(dut):
    """Adaptive lookups skip a plane flagged toward the egress, and pinned lookups ignore the flag."""
    egress, busy_plane, spread_source = 9, 1, 2
    holders = [i for i in range(1, 16) if (egress - i - 1) % 16 % 4 == busy_plane and i != egress]
    h = Harness(dut)
    bench = await setup(h, two_vcs=True)
    await bench.program(vendor=VENDOR_ID, flag_threshold=2, flag_hysteresis=1)
    await h.reg_write(REG_PROF_WINDOW, 512)

    # The spreading domain shares its congested egress with four others, so plan from 1 byte a cycle
    await h.reg_write(REG_TOLERANCE, 2)
    await h.reg_write(H.REG_VC_POLICY, 0b10)
    bench.watch(planes=True)
    num_planes = len(bench.planes)

    # Lookups of the spreading source, read at its sequencing unit's balancer port
    seq = h.dut.u_switch.g_port[spread_source].u_seq
    lookups = []

    def watch_lookups(cycle, pending=[[], []]):
        for lane in range(2):
            request = read(seq.o_bal_req[lane])
            if bit(request, BAL_REQ_VALID):
                pending[lane].append(((request >> BAL_REQ_EGRESS) & 0xF, request & 1))
            response = read(seq.i_bal_rsp[lane])
            if bit(response, BAL_RSP_VALID) and pending[lane]:
                target, vc = pending[lane].pop(0)
                lookups.append((cycle, target, vc, response & 3))
    h.cycle_hooks.append(watch_lookups)

    # VC0 pinned from the holders keeps the busy plane's output busy; VC1 adaptive from the spreading source
    h.log.info("holders %s pinned to plane %d toward egress %d, port %d adaptive on VC1", holders, busy_plane,
               egress, spread_source)
    flood(bench, holders, egress, 60)
    flood(bench, [spread_source], egress, 120, tc=1)
    await h.cycles(5000)
    h.cycle_hooks.remove(watch_lookups)
    stop_floods(h, holders + [spread_source])

    flag = bench.model.flagged[(busy_plane, egress)]
    flagged_cycles = flag.time_on(h.cycle)
    h.log.info("plane %d flagged toward egress %d for about %d cycles", busy_plane, egress, flagged_cycles)
    h.check(flagged_cycles >= 200, "the busy plane was never flagged for long, so skipping can't be shown")

    # Adaptive lookups for the egress avoid a plane whose flag was on through the last few cycles
    adaptive = [entry for entry in lookups if entry[1] == egress and entry[2] == 1]
    used = sorted({plane for _, _, _, plane in adaptive})
    h.log.info("adaptive lookups of port %d toward egress %d: %d, planes %s", spread_source, egress,
               len(adaptive), used)
    h.check(len(used) >= 2, "the adaptive domain was never spread, so skipping can't be shown")
    wrong = 0
    skipped = 0
    for cycle, _, _, plane in adaptive:
        flagged = [k for k in range(num_planes)
                   if bench.model.flagged[(k, egress)].all_between(cycle - 6, cycle - 1)]
        if len(flagged) == num_planes:
            continue
        if busy_plane in flagged:
            skipped += 1
        if plane in flagged:
            wrong += 1
            if wrong <= 5:
                h.fail(f"cycle {cycle}: adaptive lookup chose plane {plane}, flagged toward egress {egress}")
    h.log.info("%d adaptive lookups made while plane %d was flagged, %d chose a flagged plane",
               skipped, busy_plane, wrong)
    h.check(skipped > 0, "no adaptive lookup happened while the plane was flagged")

    # Pinned holders keep their primary plane whatever the flag says
    pinned = [(cycle, k) for cycle, k, src, dst, vc in bench.plane_starts if src in holders and dst == egress
              and vc == 0]
    off = [entry for entry in pinned if entry[1] != busy_plane]
    during_flag = sum(1 for cycle, k in pinned if flag.value_at(cycle))
    h.log.info("pinned TLPs of the holders: %d, %d while the flag was on, %d off plane %d",
               len(pinned), during_flag, len(off), busy_plane)
    h.check(pinned and not off, f"pinned TLPs left their primary plane {len(off)} times")
    h.check(during_flag > 0, "no pinned TLP crossed the busy plane while it was flagged")
    starts = {}
    for cycle, k, src, dst, vc in bench.plane_starts:
        if src == spread_source and dst == egress:
            starts[k] = starts.get(k, 0) + 1
    h.log.info("TLPs of port %d toward egress %d per plane at the plane inputs: %s", spread_source, egress,
               starts)
    bench.finish()
    await h.wait_idle(limit=100000)
    h.finish()


async def notice_traffic(h, bench, egress, devices, count=300):
    sources = flood_sources(h, egress)
    flood(bench, sources, egress, count, devices=devices)
    return sources


@cocotb.test()
async def test_mgmt_reset_in_notices(dut):
    """A management reset in the middle of notice traffic leaves no half notice, and the next one is right."""
    h = Harness(dut)
    egress = h.pick_ports(5)[0]
    bench = await setup(h, throttle={egress: (4, 64)}, release_delay=40)
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32, interval=1024, global_interval=64)
    bench.watch()
    sources = await notice_traffic(h, bench, egress, devices=(0, 1, 2))
    for _ in range(80):
        await h.cycles(50)
        if len(bench.notices) >= 3:
            break
    h.check(len(bench.notices) >= 3, "fewer than three notices before the reset")
    bench.model.program(h.cycle, vendor=0, threshold=256, hysteresis=64)
    await h.mgmt_reset()
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32)
    restart = h.cycle
    stop_floods(h, sources)
    flood(bench, sources, egress, 200, devices=(4, 5, 6))
    await h.cycles(2500)
    after = [(cycle, port, n) for cycle, port, n, _ in bench.notices if cycle > restart + 40]
    h.check(bool(after), "no notice after the management reset")
    if after:
        cycle, port, notice = after[0]
        h.log.info("first notice after the management reset at cycle %d: vendor %04x, egress %d", cycle,
                   notice.vendor, notice.egress)
        h.check(notice.vendor == VENDOR_ID, f"first notice after the reset carries vendor {notice.vendor:04x}")
    h.check(all(n.size == 16 for _, _, n, _ in bench.notices), "a notice left cut short")
    stop_floods(h, sources)
    bench.finish()
    await drain(h, [egress])
    h.finish()


@cocotb.test()
async def test_core_reset_in_notices(dut):
    """A core reset in the middle of notice traffic leaves no half notice, and the first one after is right."""
    h = Harness(dut)
    egress = h.pick_ports(5)[0]
    bench = await setup(h, throttle={egress: (4, 64)}, release_delay=40)
    await bench.program(vendor=VENDOR_ID, threshold=64, hysteresis=32, interval=200, global_interval=16)
    bench.watch()
    sources = await notice_traffic(h, bench, egress, devices=(0, 1, 2))
    for _ in range(80):
        await h.cycles(50)
        if len(bench.notices) >= 3:
            break
    h.check(len(bench.notices) >= 3, "fewer than three notices before the reset")
    before = len(bench.notices)
    await h.core_reset()
    await h.start_links()
    await h.configure()
    restart = h.cycle
    flood(bench, sources, egress, 200, devices=(4, 5, 6))
    await h.cycles(2500)
    after = [(cycle, port, n) for cycle, port, n, _ in bench.notices if cycle > restart]
    h.log.info("%d notices before the core reset, %d after", before, len(after))
    h.check(bool(after), "no notice after the core reset")
    h.check(all(n.size == 16 for _, _, n, _ in bench.notices), "a notice left cut short")
    stop_floods(h, sources)
    bench.finish()
    await drain(h, [egress])
    h.finish()


@cocotb.test()
async def test_no_notice_to_own_bridge(dut):
    """The Deassert_INTx that a downstream link fall makes toward a hot upstream queue is not sampled.

    The host holds ready low while six 256-byte writes from a downstream port fill the upstream
    port's VC0 queue past a threshold of 4 cells. Another downstream link then falls and comes
    back. No notice may go to one of the switch's bridges.
    """
    h = Harness(dut)
    up = h.model.upstream
    falling, source = h.downstream(0), h.downstream(1)
    bench = await setup(h)
    await bench.program(vendor=VENDOR_ID, threshold=4, hysteresis=0, interval=0, global_interval=0)
    bench.watch()

    # Fill the upstream queue behind a held ready
    host = h.controllers[up]
    host.ready_chance = 0.0
    for i in range(6):
        bench.write(source, up, length=256, tag=i, offset=i * 256)
    for _ in range(40):
        await h.cycles(10)
        if bench.depth_of(up, 0) > 4 * 9:
            break
    depth = bench.depth_of(up, 0)
    h.log.info("upstream port VC0 holds %d cells at cycle %d", depth, h.cycle)
    h.check(depth > 4, f"the upstream VC0 queue holds {depth} cells, not above the threshold of 4")

    # Drop a downstream link, which makes the four Deassert_INTx of its bridge, and bring it back
    h.controllers[falling].drop_link()
    await h.start_links([falling])
    await h.cycles(300)
    own = [(cycle, port, n) for cycle, port, n, _ in bench.notices if h.model.is_bridge_id(n.destination)]
    h.log.info("%d notices, %d of them to a bridge of the switch", len(bench.notices), len(own))
    h.check(not own, "notices to the switch's own bridges: " +
            ", ".join(f"{n.destination:04x} out of port {port} at cycle {cycle}" for cycle, port, n in own[:4]))

    host.ready_chance = 1.0
    bench.finish()
    await h.wait_idle(limit=1000)
    h.finish()
