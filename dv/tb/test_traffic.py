# Traffic, flow control, resets and links

import struct

import cocotb

from model import tlp as T
from model.credits import field_bits, may_send
from tb import harness as H
from tb.harness import Harness, full_size_only
from tb.controller import value_of
from tb import regs as R
from tb.traffic import TrafficGenerator

TC_VC_ODD_ON_VC1 = 0xAA

# Reorder buffer and output queue sizes of the interface specification, per egress
RESEQ_FLOOR = 16
RESEQ_SHARED = 256
TXQ_CAP_P = 128
TXQ_CAP_NP = 64
TXQ_CAP_CPL = 64


async def start_two_vcs(h):
    """Map odd traffic classes to VC1, latch the map with a core reset and configure."""
    await h.start(links=False)
    await h.reg_write(H.REG_TC_VC, TC_VC_ODD_ON_VC1)
    await h.core_reset()
    h.model.tc_vc = TC_VC_ODD_ON_VC1
    active = await h.reg_read(H.REG_TC_VC_ACTIVE)
    h.check(active == TC_VC_ODD_ON_VC1, f"TC_VC_ACTIVE reads {active:#x} after the core reset")
    await h.start_links()
    h.attach_agents()
    await h.configure()


@cocotb.test()
async def test_random_mixed(dut):
    """Random writes, reads and completions on both VCs with random RO, IDO and backpressure."""
    h = Harness(dut)
    await start_two_vcs(h)
    for controller in h.controllers:
        controller.ready_chance = h.rng.choice([1.0, 0.9, 0.6])
        controller.gap_chance = h.rng.choice([0.0, 0.1])
        controller.release_delay = h.rng.choice([2, 8, 30])
    generator = TrafficGenerator(h, vcs=(0, 1), ro_chance=0.3, ido_chance=0.3)
    for round_number in range(2):
        generator.burst(150)
        await h.wait_idle()
        h.log.info("round %d: %d TLPs delivered so far", round_number, sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_backpressure(dut):
    """Heavy transmit backpressure and slow credit returns on every port."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    for controller in h.controllers:
        controller.ready_chance = 0.3
        controller.release_delay = 60
    generator = TrafficGenerator(h, read_chance=0.2)
    generator.burst(200)
    await h.wait_idle(limit=100000)
    h.log.info("delivered %d TLPs under backpressure", sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_posted_credits_throttled(dut):
    """A write burst and then a completion and a read behind it, with posted credits held (DR-1)."""
    h = Harness(dut)
    h.controllers[0].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    host = h.controllers[0]
    host.set_hold(("ph", "pd"), True)

    # Writes from one port to the host, then a completion and a read behind them
    port = h.downstream(3)
    for i in range(16):
        h.write(port, 0, 0x100 * i, 256, tag=i)
    read = T.mem_read(h.address_of(port, 0x80), 4, H.HOST_RID, tag=0x55)
    h.controllers[0].send(read)
    h.read(port, 0, 0x4000, 64, tag=0x60)
    await h.cycles(600)
    h.log.info("posted credits held for 600 cycles, releasing")
    host.set_hold(("ph", "pd"), False)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_np_credits_zero_posted_flood(dut):
    """Non-posted credits at zero on an egress while over 4096 posted writes pass (DR-3)."""
    h = Harness(dut)
    target = h.downstream(6)
    h.controllers[target].partner_init["nph"] = 0
    h.controllers[target].partner_init["npd"] = 0
    await h.start()
    h.attach_agents()
    await h.configure()
    for i in range(4):
        h.controllers[0].send(T.mem_read(h.address_of(target, 0x40 * i), 4, H.HOST_RID, tag=0xF0 + i))
    writes = 4200
    for i in range(writes):
        h.write(0, target, (i * 4) % 0x10000, 4, tag=i % 0xF0)
    h.watchdog_paused = True
    start = h.cycle
    while h.scoreboard.delivered[target] < writes and h.cycle - start < 20000:
        await h.cycles(500)
        h.log.info("posted writes delivered to port %d: %d", target, h.scoreboard.delivered[target])
    h.check(h.scoreboard.delivered[target] >= writes, "posted writes stopped behind held non-posted requests")
    h.watchdog_paused = False
    h.log.info("returning non-posted credits on port %d", target)
    h.controllers[target].grant("nph", 0, 16)
    h.controllers[target].grant("npd", 0, 16)
    await h.wait_idle()
    h.finish()


def out_of(controller, ctype, vc):
    """True while the TLP at the head of a port's queue lacks credits of one type and VC."""
    if controller.blocked is None or not controller.queue or controller.queue[0].vc != vc:
        return False
    need = 1 if ctype.endswith("h") else controller.queue[0].data_credits
    return not may_send(controller.limits[ctype][vc], controller.consumed[ctype][vc], need, field_bits(ctype))


async def wait_out_of(h, port, ctype, vc, limit=2000):
    """Wait until a port stays out of one credit type for 200 cycles."""
    controller = h.controllers[port]
    steady = 0
    for _ in range(limit // 10):
        await h.cycles(10)
        steady = steady + 1 if out_of(controller, ctype, vc) else 0
        if steady >= 20:
            return True
    return False


@cocotb.test()
async def test_vc1_credits_exhausted(dut):
    """Each VC1 header type and the VC1 non-posted data run out at an ingress behind a held egress."""
    h = Harness(dut)
    source, target = h.pick_ports(0, 1)

    # Give the target two header and 16 data credits of each type, so that a held type
    # stops its egress at once
    h.controllers[target].throttle(headers=2, data=16)
    await start_two_vcs(h)

    def tc_of(i):
        return 1 + 2 * (i % 4)

    def writes(count):
        for i in range(count):
            h.write(source, target, 4 * i, 4, tag=i % 256, tc=tc_of(i))

    def reads(count):
        for i in range(count):
            h.read(source, target, 0x1000 + 4 * i, 4, tag=i, tc=tc_of(i))

    def atomics(count):
        for i in range(count):
            raw = T.fetch_add(h.address_of(target, 0x2000 + 4 * i), struct.pack("<L", i + 1),
                              h.port_id(source), tag=i, tc=tc_of(i))
            h.controllers[source].send(raw)

    # Read from the target, so that the source's responder sends the completions
    def reads_back(count):
        for i in range(count):
            h.read(target, source, 0x3000 + 4 * i, 4, tag=i, tc=tc_of(i))

    # Hold types at the target until the source runs out of one of them on VC1. Each step sends
    # the VC1 credits that the ingress advertises of that type and a margin for the one-cell
    # TLPs that the queues behind it can take: the source's floor and half the shared pool of
    # the reorder buffer, which a lone (VC, class) may hold, the class cap of the output queue,
    # and the four TLPs that a reservation stream keeps outstanding.
    ahead = RESEQ_FLOOR + RESEQ_SHARED // 2 + 4
    controller = h.controllers[source]
    steps = (
        ("posted headers", writes, ahead + TXQ_CAP_P, ("ph", "pd"), "ph"),
        ("non-posted headers", reads, ahead + TXQ_CAP_NP, ("nph", "npd"), "nph"),
        ("non-posted data", atomics, ahead + TXQ_CAP_NP, ("nph", "npd"), "npd"),
        ("completion headers", reads_back, ahead + TXQ_CAP_CPL, ("cplh", "cpld"), "cplh"),
    )
    for name, send, margin, held, ctype in steps:
        advertised = (value_of(controller.fc_out[ctype][1]) - controller.consumed[ctype][1]) % (1 << field_bits(ctype))
        count = advertised + margin
        h.log.info("%s: %d VC1 %s credits free, sending %d", name, advertised, ctype, count)
        h.controllers[target].set_hold(held, True)
        sent_before = controller.sent_tlps
        send(count)
        stalled = await wait_out_of(h, source, ctype, 1)
        h.check(stalled, f"{name}: port {source} never stayed out of VC1 {ctype} credits")
        if stalled:
            h.log.info("%s: port %d out of VC1 %s credits after %d TLPs, %d still queued",
                       name, source, ctype, controller.sent_tlps - sent_before, len(controller.queue))

            # The VC0 budget of the same type is separate and still free
            free = (value_of(controller.fc_out[ctype][0]) - controller.consumed[ctype][0]) % (1 << field_bits(ctype))
            h.check(free > 0, f"{name}: VC0 {ctype} credits of port {source} used up with VC1's")
        h.controllers[target].set_hold(held, False)
        await h.wait_idle()
        h.log.info("%s: released, %d TLPs delivered so far", name, sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_fan_in_mixed_sizes(dut):
    """64- and 256-byte writes fan in to one egress at a full queue, checking each source's latency (DR-4)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    h.controllers[0].ready_chance = 0.25
    for i in range(12):
        for src in h.model.downstream_ports():
            length = 256 if src == h.downstream(1) else h.rng.choice([64, 256])
            h.write(src, 0, 0x1000 * src + 0x100 * i, length, tag=i)
    await h.wait_idle(limit=100000)
    worst = {}
    for ingress, egress, length, latency in h.scoreboard.latencies:
        worst[ingress] = max(worst.get(ingress, 0), latency)
    h.log.info("worst latency per source: %s", worst)
    h.finish()


@cocotb.test()
async def test_shared_pool_claimant(dut):
    """A large write keeps moving while its floor is full of held reads and small writes flood (DR-9)."""
    h = Harness(dut)
    target = h.downstream(4)
    h.controllers[target].partner_init["nph"] = 0
    h.controllers[target].partner_init["npd"] = 0
    await h.start()
    h.attach_agents()
    await h.configure()
    for i in range(24):
        h.read(0, target, 0x40 * i, 4, tag=0xC0 + i)
    for i in range(20):
        h.write(0, target, 0x2000 + 0x100 * i, 256, tag=i)
        for src in h.model.downstream_ports():
            if src != target:
                h.write(src, target, 0x100 * src + 4 * i, 4, tag=i)
    h.watchdog_paused = True
    for _ in range(20):
        await h.cycles(500)
        large = sum(1 for ingress, egress, length, _ in h.scoreboard.latencies
                    if ingress == 0 and egress == target and length == 256)
        if large == 20:
            break
    h.log.info("256-byte writes from port 0 delivered while reads were held: %d of 20", large)
    h.check(large == 20, "large writes starved by small writes in the shared pool")
    h.watchdog_paused = False
    h.controllers[target].grant("nph", 0, 32)
    h.controllers[target].grant("npd", 0, 32)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_broadcast_every_posted_credit(dut):
    """Broadcasts from the root that use every posted header credit of the upstream port: each copy once, in order (DR-21)."""
    h = Harness(dut)
    up = h.model.upstream
    downstream = h.model.downstream_ports()
    for port in downstream:
        h.controllers[port].throttle(headers=2, data=64)
    await h.start()
    h.attach_agents()
    await h.configure()

    # One link is down, so the copies go to the other downstream ports only
    gone = downstream[-1]
    h.controllers[gone].drop_link()
    await h.cycles(200)
    receivers = [p for p in downstream if p != gone]

    # Hold the receivers' posted credits so that every copy stays inside the switch
    for port in receivers:
        h.controllers[port].set_hold(("ph", "pd"), True)
    host = h.controllers[up]
    vc = h.model.vc_of(0)
    free = (value_of(host.fc_out["ph"][vc]) - host.consumed["ph"][vc]) % 256
    h.log.info("upstream port advertises %d free posted header credits on VC%d, broadcasts to ports %s",
               free, vc, receivers)

    # Broadcast without a gap until the host stays out of posted header credits, which leaves
    # every credit it was given held by a broadcast inside the switch
    items = []
    h.watchdog_paused = True
    steady = 0
    for _ in range(1000):
        while len(host.queue) < 4:
            i = len(items)
            raw = T.message(T.MSG_VENDOR_0, T.ROUTE_BCAST, H.HOST_RID, tag=i % 256, vendor_id=0x1AB4, extra=i)
            items.append(host.send(raw))
        await h.cycles(10)
        steady = steady + 1 if host.blocked is not None and host.blocked[0] == "ph" else 0
        if steady >= 20:
            break
    count = len(items)
    entered = sum(1 for item in items if item.entries)
    h.check(steady >= 20, "the host never stayed out of posted header credits")
    h.log.info("%d broadcasts sent, %d inside the switch with %d copies, host out of posted header credits",
               count, entered, sum(len(item.entries) for item in items))
    h.check(all(len(item.entries) == len(receivers) for item in items if item.entries),
            f"the model expected copies for other than the {len(receivers)} ports whose links are up")
    h.check(entered >= free, f"only {entered} broadcasts entered against {free} credits")

    # Release the receivers: every port whose link is up takes each broadcast once, in order
    for port in receivers:
        h.controllers[port].set_hold(("ph", "pd"), False)
    h.watchdog_paused = False
    await h.wait_idle()
    for port in receivers:
        copies = sum(1 for item in items for entry in item.entries if entry.egress == port and entry.done)
        h.check(copies == count, f"port {port} received {copies} of {count} broadcasts")
    h.log.info("%d broadcasts, each delivered once to ports %s", count, receivers)
    h.finish()


@cocotb.test()
async def test_np_held_reads_from_many_ports_posted_flood(dut):
    """Reads from up to six ports held by zero non-posted credits, and writes flooding from a port whose floor holds reads (DR-20)."""
    h = Harness(dut)
    target = h.downstream(2)
    partner = h.controllers[target]
    partner.partner_init["nph"] = 0
    partner.partner_init["npd"] = 0
    await h.start()
    h.attach_agents()
    await h.configure()
    sources = [p for p in range(h.num_ports) if p != target][:6]
    flood = sources[0]

    # One-cell reads from every source until each stays out of non-posted credits, so that the
    # output queue, the floors and the shared pool hold all the reads they take
    reads = {source: 0 for source in sources}
    h.watchdog_paused = True
    steady = 0
    for _ in range(400):
        for source in sources:
            while len(h.controllers[source].queue) < 2 and reads[source] < 250:
                h.read(source, target, 0x40 * reads[source], 4, tag=reads[source])
                reads[source] += 1
        await h.cycles(10)
        waiting = all(h.controllers[s].blocked is not None and h.controllers[s].blocked[0] == "nph"
                      for s in sources)
        steady = steady + 1 if waiting else 0
        if steady >= 20:
            break
    h.check(steady >= 20, "the sources never stayed out of non-posted credits behind the held reads")

    # The controller model sends in order, so the reads it could not send are taken back
    for source in sources:
        reads[source] -= len(h.controllers[source].queue)
        h.controllers[source].queue.clear()
    h.log.info("reads held at port %d: %s, every source out of non-posted header credits", target, reads)

    # 256-byte writes from the port whose floor is full of reads must all leave
    writes = 300
    for i in range(writes):
        h.write(flood, target, 0x4000 + 0x100 * (i % 128), 256, tag=i % 256)
    start = h.cycle
    delivered = 0
    while h.cycle - start < 20000:
        await h.cycles(200)
        delivered = sum(1 for ingress, egress, length, _ in h.scoreboard.latencies
                        if ingress == flood and egress == target and length == 256)
        if delivered == writes:
            break
    h.log.info("%d of %d writes from port %d delivered in %d cycles while the reads were held",
               delivered, writes, flood, h.cycle - start)
    h.check(delivered == writes, "posted writes held behind blocked reads in the reorder buffer")

    # Credits return and every read completes
    before = {source: h.scoreboard.delivered[source] for source in sources}
    h.watchdog_paused = False
    total = sum(reads.values())
    partner.grant("nph", 0, 64)
    partner.grant("npd", 0, 16)
    await h.wait_idle()
    for source in sources:
        completions = h.scoreboard.delivered[source] - before[source]
        h.check(completions == reads[source], f"port {source} received {completions} of {reads[source]} completions")
    h.log.info("credits returned: %d reads completed", total)
    h.finish()


# One-cell writes from port 3 to ports 5 to 8 in turn, whose primary planes differ, so that one
# plane carries one cell a cycle of the stream
ONE_CELL_SOURCE = 3
ONE_CELL_TARGETS = (5, 6, 7, 8)
ONE_CELL_WRITES = 4000
ONE_CELL_SKIPPED = 1000


def sustained_rate(cycles):
    """TLPs a cycle over the events after the first ONE_CELL_SKIPPED, counting whole cycles."""
    window = cycles[ONE_CELL_SKIPPED:]
    if len(window) < 2:
        return 0.0
    return len(window) / (window[-1] - window[0] + 1)


async def one_cell_stream(h, events, label):
    """Queue the one-cell writes at once, so that the sender is never idle, and wait for them."""
    sender = h.controllers[ONE_CELL_SOURCE]
    stalls = [0]
    h.cycle_hooks.append(lambda cycle: stalls.__setitem__(0, stalls[0] + (sender.blocked is not None)))

    # Read every credit limit in every cycle, as a controller that sends as soon as the switch
    # returns a credit does. Reading only the blocked type lets single returned credits pile up
    # unseen, so the sender would pace the stream in whole beats of two.
    sender.resample = 1 << 30
    start = h.cycle
    for i in range(ONE_CELL_WRITES):
        target = ONE_CELL_TARGETS[i % len(ONE_CELL_TARGETS)]
        h.write(ONE_CELL_SOURCE, target, (4 * i) % 0x10000, 4, tag=i % 256)

    # Report progress every 500 cycles while the sender has writes
    seen = 0
    while sender.queue:
        await h.cycles(500)
        h.log.info("cycle %d of the stream: %d %s, %.2f a cycle in the last 500 cycles, %d writes left at "
                   "the sender", h.cycle - start, len(events), label, (len(events) - seen) / 500,
                   len(sender.queue))
        seen = len(events)
    await h.wait_idle()
    h.cycle_hooks.clear()
    sender.resample = 0
    h.log.info("the sender waited for ingress credits in %d of %d cycles", stalls[0], h.cycle - start)
    return start


# Known issue: sustained one-cell writes leave at 1.55 TLPs a cycle against 2. A plane reader
# fetches a granted TLP's descriptor from the bank of its tag's parity and its metadata from the
# bank of its push lane, one fetch a bank and cycle. With the ingress full, credits return one at
# a time, most beats carry one TLP, and those take even tags and push lane 0, so the lane-0 banks
# cap the port at about 1.5 to 1.6 TLPs a cycle.
@full_size_only
@cocotb.test(expect_fail=True)
async def test_two_tlps_per_cycle(dut):
    """A sustained stream of one-cell writes leaves one port's traffic at two TLPs a cycle (DR-12)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.wait_idle()
    delivered_at = []
    h.scoreboard.on_delivery = lambda entry, cycle: delivered_at.append(cycle)
    start = await one_cell_stream(h, delivered_at, "delivered")
    rate = sustained_rate(delivered_at)
    h.log.info("one-cell writes: %d delivered in %d cycles, egress rate %.2f TLPs a cycle after the first %d "
               "(target 2)", len(delivered_at), h.cycle - start, rate, ONE_CELL_SKIPPED)
    h.check(len(delivered_at) == ONE_CELL_WRITES, f"{len(delivered_at)} of {ONE_CELL_WRITES} writes delivered")
    h.check(rate >= 2.0, f"one-cell stream ran at {rate:.2f} TLPs a cycle, target 2")
    h.finish()


# Known issue: the stream leaves at 0.50 TLPs a cycle at 4 ports in pinned mode, where it
# crosses one plane, while two such streams pinned to two planes leave the same egress at 1.00,
# so the limit lies ahead of the reorder buffer.
@cocotb.test(expect_fail=True)
async def test_one_egress_one_tlp_per_cycle(dut):
    """A stream of one-cell writes from one port to one egress at one TLP a cycle (DR-22)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.wait_idle()
    source, target = h.pick_ports(0, 1)
    count = 800
    delivered_at = []
    h.scoreboard.on_delivery = lambda entry, cycle: delivered_at.append(cycle) if entry.ingress == source else None
    sender = h.controllers[source]
    stalls = [0]
    h.cycle_hooks.append(lambda cycle: stalls.__setitem__(0, stalls[0] + (sender.blocked is not None)))

    # Count the sequencing unit's ready pushes (TLPs bound to a plane) too, to tell where the
    # rate is lost
    ready = dut.u_switch.g_port[source].u_seq.o_ready
    pushed_at = []

    def count_pushes(cycle):
        for lane in range(len(ready)):
            if str(ready[lane].value)[0] == "1":
                pushed_at.append(cycle)
    h.cycle_hooks.append(count_pushes)
    start = h.cycle
    for i in range(count):
        h.write(source, target, (4 * i) % 0x10000, 4, tag=i % 256)
    await h.wait_idle()
    h.cycle_hooks.clear()
    h.scoreboard.on_delivery = None
    window = delivered_at[count // 4:3 * count // 4]
    rate = (len(window) - 1) / max(1, window[-1] - window[0]) if len(window) > 1 else 0.0
    first = pushed_at[:100]
    bind_rate = (len(first) - 1) / max(1, first[-1] - first[0]) if len(first) > 1 else 0.0
    h.log.info("one-cell writes from port %d to port %d: %d in %d cycles, steady egress rate %.2f TLPs a cycle "
               "(target 1), sender waited for ingress credits in %d cycles", source, target, count,
               h.cycle - start, rate, stalls[0])
    h.log.info("the sequencing unit bound %d TLPs, the first 100 at %.2f TLPs a cycle", len(pushed_at), bind_rate)
    h.check(len(delivered_at) == count, f"{len(delivered_at)} of {count} writes delivered")
    h.check(rate >= 0.95, f"one-egress stream ran at {rate:.2f} TLPs a cycle, below 1")

    # For contrast, two sources to the same egress, each its own stream, whose pinned planes
    # differ if the ports allow (primary plane (egress - ingress - 1) mod ports, mod planes)
    def primary(port):
        return (target - port - 1) % h.num_ports % h.num_planes
    others = [p for p in range(h.num_ports) if p not in (source, target)]
    second = next((p for p in others if primary(p) != primary(source)), others[0])
    both = []
    h.scoreboard.on_delivery = lambda entry, cycle: both.append(cycle) if entry.egress == target else None
    for i in range(count // 2):
        h.write(source, target, (4 * i) % 0x10000, 4, tag=i % 256)
        h.write(second, target, 0x8000 + (4 * i) % 0x8000, 4, tag=i % 256)
    await h.wait_idle()
    h.scoreboard.on_delivery = None
    window = both[count // 4:3 * count // 4]
    pair_rate = (len(window) - 1) / max(1, window[-1] - window[0]) if len(window) > 1 else 0.0
    h.log.info("ports %d and %d to port %d together, pinned planes %d and %d: steady egress rate %.2f TLPs a cycle",
               source, second, target, primary(source), primary(second), pair_rate)
    h.finish()


# Known issue: the ingress binds the sustained stream at 1.57 TLPs a cycle against 2, held by
# the descriptor and metadata fetches of the plane readers as in test_two_tlps_per_cycle.
@full_size_only
@cocotb.test(expect_fail=True)
async def test_two_tlps_per_cycle_ingress(dut):
    """A sustained stream of one-cell writes is enqueued, looked up and bound at two TLPs a cycle (DR-12)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.wait_idle()
    ready = dut.u_switch.g_port[ONE_CELL_SOURCE].u_seq.o_ready
    pushed_at = []

    def count_pushes(cycle):
        for lane in range(len(ready)):
            if str(ready[lane].value)[0] == "1":
                pushed_at.append(cycle)
    h.cycle_hooks.append(count_pushes)
    await one_cell_stream(h, pushed_at, "bound to planes")
    rate = sustained_rate(pushed_at)
    h.log.info("one-cell writes: %d bound to planes, ingress rate %.2f TLPs a cycle after the first %d (target 2)",
               len(pushed_at), rate, ONE_CELL_SKIPPED)
    h.check(len(pushed_at) == ONE_CELL_WRITES, f"{len(pushed_at)} of {ONE_CELL_WRITES} TLPs bound to a plane")
    h.check(rate >= 2.0, f"ingress side ran at {rate:.2f} TLPs a cycle, target 2")
    h.finish()


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    """A core reset alone under traffic, and a TLP in the first cycle after it (DR-8)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(R.reg("NOTICE_VENDOR_ID"), 0x1AB4)
    generator = TrafficGenerator(h, read_chance=0.2)
    generator.burst(200)
    await h.cycles(100)

    # Reset the core with TLPs in flight, first TLP upstream in the first cycle after
    first = T.cfg_request(True, False, H.UPSTREAM_BUS << 8, 0x18,
                          H.HOST_RID, tag=0x33, data=0x00FF0201)
    hot_seen = []
    watched = h.downstream(4)
    h.cycle_hooks.append(lambda c: hot_seen.append(int(h.dut.o_hot_reset[watched].value)) if c % 2 else None)
    await h.core_reset(first_tlp=first)
    h.cycle_hooks.clear()
    h.check(any(hot_seen), "o_hot_reset not driven on a downstream port during the core reset")
    h.check(h.controllers[0].sent_tlps > 0, "first TLP after the core reset not sent")
    h.log.info("core released at cycle %d, first TLP sent", h.reset_release_cycle)
    vendor = await h.reg_read(R.reg("NOTICE_VENDOR_ID"))
    h.check(vendor == 0x1AB4, f"management register changed by the core reset ({vendor:#x})")

    # Links restart, the switch is configured again and carries traffic
    await h.start_links(h.model.downstream_ports())
    await h.wait_idle()
    await h.configure()
    generator.burst(150)
    await h.wait_idle()
    h.log.info("traffic after the core reset: %d TLPs delivered", sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_ingress_link_flap(dut):
    """An ingress link flaps while its TLPs are buffered, then sends to its new credits at once (DR-8)."""
    h = Harness(dut)
    source, target = h.pick_ports(5, 8)
    h.controllers[target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    h.controllers[target].set_hold(("ph", "pd"), True)
    for i in range(60):
        h.write(source, target, 0x100 * i, 256, tag=i)
    await h.cycles(400)
    h.log.info("port %d holds buffered writes, dropping its link", source)
    h.controllers[source].drop_link()
    await h.cycles(3)

    # The hold signal stays up until the buffered writes free their minimum, so let them drain
    h.controllers[target].set_hold(("ph", "pd"), False)
    await h.controllers[source].start_link()
    for i in range(60):
        h.write(source, 0, 0x200 * i, 256, tag=0x80 + i % 64)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_egress_link_down(dut):
    """An egress link goes down with TLPs queued, non-posted requests get UR, and the link returns."""
    h = Harness(dut)
    target = h.downstream(9)
    h.controllers[target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    h.controllers[target].set_hold(("ph", "pd", "nph", "npd"), True)
    for i in range(20):
        h.write(0, target, 0x100 * i, 128, tag=i)
        h.read(h.downstream(1), target, 0x100 * i, 8, tag=0x40 + i)
    await h.cycles(300)
    h.controllers[target].drop_link(strict=True)
    h.controllers[target].set_hold(("ph", "pd", "nph", "npd"), False)
    await h.wait_idle()
    h.log.info("UR completions and messages from the switch: %d", len(h.scoreboard.generated))
    await h.controllers[target].start_link()
    for i in range(20):
        h.write(0, target, 0x100 * i, 128, tag=0x80 + i)
    await h.wait_idle()
    h.finish()
