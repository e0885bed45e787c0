"""Balancer tests against the model of the lookup rules, plane states and plan."""
import cocotb
from cocotb.clock import Clock

from bal_model import ACTIVE, DISABLED, DRAINING, NUM_SEGS, PLAN_SETTLE, BalBench, primary


async def start(dut, seed):
    ports = len(dut.i_bind_pending_flat) // len(dut.i_plane_idle)
    planes = len(dut.i_plane_idle)
    bench = BalBench(dut, ports, planes, seed)
    dut.i_rst_n.value = 0
    bench.drive()
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    await bench.reset(4)
    dut._log.info("balancer with %d ports and %d planes out of reset", ports, planes)
    return bench


def random_lookups(prob, adaptive_ok=True):
    """Random lookups on both lanes of every port, often on one row."""

    def stimulus(b):
        for port in range(b.ports):
            h = b.rng.randrange(b.group)
            for lane in range(NUM_SEGS):
                if b.rng.random() < prob:
                    if lane and b.rng.random() < 0.5:
                        h = b.rng.randrange(b.group)
                    b.lookup(port, lane, h, b.rng.randrange(b.ports), b.rng.randrange(2))
        if not adaptive_ok or b.planning():
            b.adaptive = 0

    return stimulus


def hot_profile(hot, background):
    """Byte counts for a few hot buckets and a light background."""

    def stimulus(b):
        for port, h, rate in hot:
            if b.rng.random() < rate:
                b.profile(port, 0, h, 272)
        if b.rng.random() < background:
            b.profile(b.rng.randrange(b.ports), 1, b.rng.randrange(b.group), b.rng.randint(16, 272))

    return stimulus


@cocotb.test()
async def primaries_every_enable_pattern(dut):
    """Pinned lookups return enabled[h mod n] for every enable pattern, spread evenly per ingress."""
    bench = await start(dut, 1)
    for pattern in range(1 << bench.planes):
        bench.enable = pattern
        await bench.run(12)
        accept = bench.accept()
        dut._log.info("enable pattern %s: accepting planes %s", format(pattern, f"0{bench.planes}b"), sorted(accept))
        if pattern == 0:
            assert accept == {0}, f"the last plane was not kept: {sorted(accept)}"
        first = len(bench.answers)
        for h in range(0, bench.group, NUM_SEGS):
            def stimulus(b, h=h):
                for port in range(b.ports):
                    for lane in range(NUM_SEGS):
                        b.lookup(port, lane, h + lane, (port + h + lane + 1) % b.ports, lane)
            await bench.step(stimulus)
        await bench.run(3)
        answers = bench.answers[first:]
        assert len(answers) == bench.ports * bench.group, f"{len(answers)} answers"

        # Every ingress splits its destinations over the accepting planes within one
        by_port = {}
        for _, index, plane, item in answers:
            bucket, egress, _ = item
            port = index // NUM_SEGS
            h = bucket % bench.group
            if h < bench.ports - 1:
                by_port.setdefault(port, {}).setdefault(plane, 0)
                by_port[port][plane] += 1
        for port, counts in by_port.items():
            spread = [counts.get(k, 0) for k in sorted(accept)]
            assert max(spread) - min(spread) <= 1, f"port {port} splits {spread}"
    dut._log.info("every enable pattern checked, %d answers", bench.checked)


@cocotb.test()
async def adaptive_rows(dut):
    """A plan spreads hot rows, adaptive lookups rotate within them and skip congested planes."""
    bench = await start(dut, 2)
    bench.window = 512
    bench.tolerance = 1
    bench.pair_limit = 7
    hot = [(3 % bench.ports, 2, 0.3), (7 % bench.ports, 0, 0.25), (0, 5, 0.05), (12 % bench.ports, 9, 0.2)]
    profile = hot_profile(hot, 0.05)
    dut._log.info("adaptive: profiling hot buckets %s", [(p, h) for p, h, _ in hot])
    await bench.run(510, profile)

    def lookups(b):
        random_lookups(0.4)(b)
        for port, h, _ in hot:
            if b.rng.random() < 0.6:
                b.lookup(port, 0, h, b.rng.randrange(b.ports), 1)
                if b.rng.random() < 0.5:
                    b.lookup(port, 1, h, b.rng.randrange(b.ports), b.rng.randrange(2))
        if b.rng.random() < 0.2:
            k = b.rng.randrange(b.planes)
            e = b.rng.randrange(b.ports)
            b.congested[k][e] ^= 1
        b.adaptive = 0 if b.planning() else 3

    await bench.run(PLAN_SETTLE + 5)
    dut._log.info("adaptive: plan of the first window %s", bench.planned)
    assert len(bench.planned) <= 7, "the pair limit was passed"
    if bench.planes == 4:
        assert len(bench.planned) == 7, "the pair limit was not reached"
    await bench.run(300, lookups, "adaptive")
    used = {}
    for _, index, plane, item in bench.answers:
        bucket = item[0]
        used.setdefault(bucket, set()).add(plane)
    for port, h, _ in hot:
        bucket = port * bench.group + h
        row = {primary(h, bench.accept())} | {k for b, k in bench.planned if b == bucket}
        dut._log.info("adaptive: bucket %d used planes %s of row %s", bucket, sorted(used.get(bucket, ())), sorted(row))
        assert used.get(bucket, set()) == row
    dut._log.info("adaptive: %d answers checked", bench.checked)

    # A window without traffic returns every row to its primary
    await bench.run(600)
    assert not bench.planned, f"an idle window planned {bench.planned}"
    bench.adaptive = 3
    await bench.run(300, lookups)
    for k in range(bench.planes):
        bench.congested[k] = [0] * bench.ports
    dut._log.info("adaptive: %d answers checked after the idle window", bench.checked)


@cocotb.test()
async def hot_row_timing(dut):
    """With the register reset values, a bucket at line rate gets every plane within about 40 cycles."""
    bench = await start(dut, 3)
    bench.window = 2048
    bench.tolerance = 16
    bench.pair_limit = 64
    bench.adaptive = 3
    bench.loose = True
    hot_port, cold_port = 5 % bench.ports, 6 % bench.ports
    hot_bucket = hot_port * bench.group + 4
    await bench.run(2040, hot_profile([(hot_port, 4, 0.29), (cold_port, 1, 0.02)], 0.3))
    end_cycle = None
    seen = set()
    complete = None
    for _ in range(120):
        def probe(b):
            b.lookup(hot_port, 0, 4, 9 % b.ports, 0)
        await bench.step(probe)
        if end_cycle is None and bench.planning():
            end_cycle = bench.cycle
        if end_cycle is not None:
            for t, index, plane, item in bench.answers[-1:]:
                if t == bench.cycle:
                    seen.add(plane)
            if complete is None and len(seen) == bench.planes and bench.cycle > end_cycle + 2:
                complete = bench.cycle - end_cycle
    assert end_cycle is not None, "no window end seen"
    dut._log.info("hot row: plan %s", bench.planned)
    dut._log.info("hot row: every plane in use %s cycles after the window end", complete)
    assert complete is not None and complete <= 48, f"hot row complete after {complete} cycles"

    # Background rows below the threshold keep their primary alone
    await bench.run(3)
    bench.loose = False
    await bench.run(PLAN_SETTLE)

    def background(b):
        for port in range(b.ports):
            if port != hot_port:
                b.lookup(port, 0, b.rng.randrange(b.group), b.rng.randrange(b.ports), 0)
                b.lookup(port, 1, 1, b.rng.randrange(b.ports), 1)

    checked = bench.checked
    await bench.run(60, background)
    dut._log.info("hot row: %d background answers checked", bench.checked - checked)
    assert [b for b, _ in bench.planned] == [hot_bucket] * (bench.planes - 1), f"plan {bench.planned}"


@cocotb.test()
async def graded_rows_plan(dut):
    """Three hot buckets of graded load get the planes the greedy plan gives, in that order."""
    bench = await start(dut, 5)
    bench.window = 2048
    bench.tolerance = 8
    bench.pair_limit = 4
    bench.adaptive = 3
    bench.loose = True
    hot = [(1 % bench.ports, 2, 0.29), (2 % bench.ports, 7, 0.21), (3 % bench.ports, 11, 0.12)]
    await bench.run(2040, hot_profile(hot, 0.05))
    while not bench.planning():
        await bench.step()
    dut._log.info("graded rows: plan %s", bench.planned)
    await bench.run(PLAN_SETTLE + 5)
    bench.loose = False

    # Probe every hot row on both lanes; the bench checks each answer against its table
    def probe(b):
        for lane, (port, h, _) in enumerate(hot[:2]):
            b.lookup(port, lane, h, b.rng.randrange(b.ports), lane)
        port, h, _ = hot[2]
        if b.cycle % 2:
            b.lookup(port, 0, h, b.rng.randrange(b.ports), 1)

    checked = bench.checked
    await bench.run(200, probe)
    dut._log.info("graded rows: %d answers checked", bench.checked - checked)
    assert bench.checked - checked > 300
    rows = {port * bench.group + h for port, h, _ in hot}
    assert {b for b, _ in bench.planned} <= rows and len(bench.planned) == 4, f"plan {bench.planned}"


@cocotb.test()
async def drain_every_offset(dut):
    """A plane is disabled in every cycle offset across a lookup that binds to it."""
    bench = await start(dut, 4)
    trials = 0
    for k in range(bench.planes):
        for offset in range(-2, 7):
            for push_delay in (1, 6):
                bench.push_choices = (push_delay,)
                accept = bench.accept()
                h = next(x for x in range(bench.group) if primary(x, accept) == k)
                issued = bench.cycle + 3

                def stimulus(b, h=h, offset=offset):
                    if b.cycle + 1 == issued:
                        b.lookup(2, 0, h, 7, 0)
                    if b.cycle + 1 == issued + offset:
                        b.enable &= ~(1 << k)

                await bench.run(3 + max(offset, 0), stimulus)
                waited = 0
                while bench.state[k] != DISABLED:
                    await bench.step()
                    waited += 1
                    assert waited < 60, f"plane {k} never disabled"
                dut._log.info("plane %d, disable at lookup offset %d, bind held %d cycles: disabled after %d cycles",
                              k, offset, push_delay, waited)
                trials += 1
                bench.enable |= 1 << k
                await bench.run(4)
                assert bench.state[k] == ACTIVE
        bench.enable = (1 << bench.planes) - 1
        await bench.run(20)
    assert bench.disable_count == trials


@cocotb.test()
async def drain_random(dut):
    """Random enables under spread adaptive traffic, with busy planes and slow ingress buffers."""
    bench = await start(dut, 5)
    bench.window = 1024
    bench.tolerance = 1
    bench.pair_limit = 20
    bench.busy_noise = 0.15
    hot = [(1, 1), (9 % bench.ports, 3), (14 % bench.ports, 0)]
    await bench.run(1020, hot_profile([(port, h, 0.3) for port, h in hot], 0.1))
    await bench.run(PLAN_SETTLE + 5)

    def stimulus(b):
        random_lookups(0.5)(b)
        for port, h in hot:
            if b.rng.random() < 0.7:
                b.lookup(port, b.rng.randrange(2), h, 3 % b.ports, 1)
        if b.rng.random() < 0.03:
            b.enable ^= 1 << b.rng.randrange(b.planes)
        b.adaptive = 0 if b.planning() else 2

    await bench.run(700, stimulus, "drain random")
    dut._log.info("drain random: %d disables, %d answers checked", bench.disable_count, bench.checked)
    assert bench.disable_count >= 3


@cocotb.test()
async def refusal(dut):
    """Disabling the last accepting plane is refused once and logged."""
    bench = await start(dut, 6)
    bench.enable = 0b0001
    await bench.run(12)
    assert bench.accept() == {0}
    refusals = []

    def watch(b):
        refusals.append(int(b.dut.o_disable_refused_event.value))

    bench.enable = 0
    for _ in range(10):
        await bench.step(random_lookups(0.3, adaptive_ok=False))
        watch(bench)
    assert sum(refusals) == 1, f"refusal events {refusals}"
    assert bench.state[0] == ACTIVE
    top = bench.planes - 1
    bench.enable = 1 << top
    await bench.run(12, random_lookups(0.3, adaptive_ok=False))
    assert bench.accept() == {top}, f"accepting {sorted(bench.accept())}"
    bench.enable = 0
    await bench.run(10)
    assert bench.accept() == {top}
    bench.enable = (1 << bench.planes) - 1
    await bench.run(10, random_lookups(0.3, adaptive_ok=False))
    dut._log.info("refusal: %d answers checked", bench.checked)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with lookups, drains and a plan in progress, then lookups in the first cycle after reset."""
    bench = await start(dut, 7)
    bench.window = 256
    bench.tolerance = 1
    bench.pair_limit = 6
    for round_ in range(3):
        await bench.run(250 + 13 * round_, hot_profile([(4 % bench.ports, 4, 0.3)], 0.1))
        bench.enable = 0b1010 & ((1 << bench.planes) - 1) or 1
        await bench.run(3, random_lookups(0.5, adaptive_ok=False))
        dut._log.info("reset round %d at cycle %d", round_, bench.cycle)
        await bench.reset(2 + round_)
        bench.enable = (1 << bench.planes) - 1
        await bench.run(40, random_lookups(0.7, adaptive_ok=False))
        assert all(s == ACTIVE for s in bench.state)
    dut._log.info("reset: %d answers checked", bench.checked)
    assert DRAINING != DISABLED
