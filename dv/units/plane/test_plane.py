"""Crossbar plane tests against the ingress-buffer model and scoreboard."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from plane_model import MAX_TLP_CELLS, PLANE_GRANTS, PlaneBench

# Age after which a waiting request claims its input and output
AGE_LIMIT = 63
# Worst wait from head of queue to grant in the review case: age limit plus two TLPs at each end
REVIEW_CASE_BOUND = AGE_LIMIT + 2 * MAX_TLP_CELLS + 8


async def start(dut, seed):
    ports = len(dut.o_grant)
    bench = PlaneBench(dut, ports, seed)
    dut.i_rst_n.value = 0
    dut.i_enable.value = 1
    bench.drive_reset()
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    await bench.reset(4)
    dut._log.info("plane with %d ports out of reset", ports)
    return bench


def keep_queued(depth, pick_dst, pick_cells, inputs=None):
    """Keep every listed input's queues topped up to depth TLPs."""

    def traffic(bench):
        for src in inputs if inputs is not None else range(bench.ports):
            while bench.queued(src) < depth:
                bench.push(src, pick_dst(bench, src), pick_cells(bench))

    return traffic


def random_load(prob, depth):
    """Offer a TLP per input with the given probability, uniform over outputs and sizes."""

    def traffic(bench):
        for src in range(bench.ports):
            if bench.queued(src) < depth and bench.rng.random() < prob:
                bench.push(src, bench.rng.randrange(bench.ports), bench.rng.randint(1, MAX_TLP_CELLS))

    return traffic


def report(bench, label):
    rates = bench.rates()
    bench.log.info("%s: cells per cycle per output %s", label, " ".join(f"{r:.2f}" for r in rates))
    bench.log.info("%s: longest wait %d cycles, per input %s", label, bench.max_wait, bench.wait_by_input)
    return rates


@cocotb.test()
async def uniform_random(dut):
    """Uniform traffic at moderate load with short ready gaps."""
    bench = await start(dut, 1)
    bench.gap_prob = 0.1
    bench.start_window()
    await bench.run(2000, random_load(0.09, 8), "uniform")
    report(bench, "uniform")
    await bench.drain()
    assert bench.max_wait < 1000, f"a TLP waited {bench.max_wait} cycles"


@cocotb.test()
async def uniform_saturated(dut):
    """Every input saturated with 9-cell TLPs to uniform outputs."""
    bench = await start(dut, 2)
    traffic = keep_queued(12, lambda b, s: b.rng.randrange(b.ports), lambda b: MAX_TLP_CELLS)
    await bench.run(300, traffic)
    bench.start_window()
    await bench.run(1500, traffic, "saturated")
    rates = report(bench, "uniform saturated")
    mean = sum(rates) / len(rates)
    dut._log.info("uniform saturated: mean %.3f cells per cycle per output", mean)
    assert mean > 0.6, f"mean output rate {mean:.2f}"
    await bench.drain()


@cocotb.test()
async def adversarial(dut):
    """Hot spot, two hot outputs and rotating permutations, all checked for starvation."""
    bench = await start(dut, 3)

    def hotspot(b):
        for src in range(b.ports):
            while b.queued(src) < 6:
                hot = b.rng.random() < 0.5
                dst = 0 if hot else b.rng.randrange(b.ports)
                b.push(src, dst, b.rng.randint(1, MAX_TLP_CELLS))

    dut._log.info("adversarial: hot spot on output 0")
    await bench.run(1200, hotspot)

    def two_hot(b):
        for src in range(b.ports):
            while b.queued(src) < 6:
                b.push(src, b.rng.choice((2, 3)), b.rng.choice((1, MAX_TLP_CELLS)))

    dut._log.info("adversarial: every input to outputs 2 and 3, mixed 1- and 9-cell TLPs")
    await bench.run(1200, two_hot)

    shift = [1]

    def rotating(b):
        if b.cycle % 97 == 0:
            shift[0] = (shift[0] + 5) % b.ports
        for src in range(b.ports):
            while b.queued(src) < 4:
                b.push(src, (src + shift[0]) % b.ports, b.rng.randint(1, MAX_TLP_CELLS))

    dut._log.info("adversarial: rotating permutations")
    await bench.run(1200, rotating)
    longest = bench.oldest_wait()
    await bench.drain()
    report(bench, "adversarial")
    assert longest < 1500, f"a TLP waited {longest} cycles"
    assert min(bench.grants_by_input) > 0, "an input was never granted"
    assert bench.max_wait < 1500, f"a TLP waited {bench.max_wait} cycles"


@cocotb.test()
async def review_starvation_case(dut):
    """Streams 0 to 1 and 4 to 5 (2 to 3 at four ports) saturate with 9-cell TLPs while input 4 (2) holds a TLP for output 1."""
    bench = await start(dut, 4)
    second = max(2, bench.ports // 4)
    worst = 0
    for offset in range(MAX_TLP_CELLS):
        dut._log.info("review case: input %d stream starts %d cycles after input 0", second, offset)
        bench.max_wait = 0
        started = bench.cycle

        def streams(b):
            while b.queued(0) < 4:
                b.push(0, 1, MAX_TLP_CELLS)
            if b.cycle - started >= offset:
                while len(b.fifos[second][second + 1]) < 4:
                    b.push(second, second + 1, MAX_TLP_CELLS)
                if not b.fifos[second][1] and b.cycle - started > 40:
                    b.push(second, 1, MAX_TLP_CELLS)

        await bench.run(300, streams)
        dut._log.info("review case offset %d: longest wait %d cycles, %d->1 TLPs %d",
                      offset, bench.oldest_wait(), second, bench.seq[second][1])
        worst = max(worst, bench.oldest_wait())
        await bench.drain()
    dut._log.info("review case: worst wait %d cycles against a bound of %d", worst, REVIEW_CASE_BOUND)
    assert worst <= REVIEW_CASE_BOUND, f"a TLP waited {worst} cycles"


@cocotb.test()
async def fairness(dut):
    """Every input saturates one output, each input must get an even share."""
    bench = await start(dut, 5)
    traffic = keep_queued(4, lambda b, s: 3, lambda b: b.rng.randint(1, MAX_TLP_CELLS))
    await bench.run(200, traffic)
    before = list(bench.grants_by_input)
    await bench.run(2000, traffic, "fairness")
    share = [a - b for a, b in zip(bench.grants_by_input, before)]
    dut._log.info("fairness: TLPs granted per input %s", share)
    mean = sum(share) / len(share)
    assert min(share) >= 0.8 * mean, f"unfair shares {share}"
    limit = (bench.ports - 1) * 2 * MAX_TLP_CELLS + AGE_LIMIT
    dut._log.info("fairness: longest wait %d cycles against %d", bench.oldest_wait(), limit)
    assert bench.oldest_wait() <= limit, f"a TLP waited {bench.oldest_wait()} cycles"
    await bench.drain()


@cocotb.test()
async def back_to_back(dut):
    """A permutation of 9-cell streams must keep every output busy."""
    bench = await start(dut, 6)
    traffic = keep_queued(4, lambda b, s: (s + 3) % b.ports, lambda b: MAX_TLP_CELLS)
    await bench.run(200, traffic)
    bench.start_window()
    await bench.run(1000, traffic, "back to back")
    rates = report(bench, "back to back 9-cell")
    assert min(rates) >= 0.95, f"output rate {min(rates):.3f} below 0.95"

    dut._log.info("back to back: two inputs alternate over two outputs")
    bench.start_window()
    turn = {}

    def crossing(b):
        for src in (0, 1):
            while b.queued(src) < 4:
                turn[src] = turn.get(src, src) ^ 1
                b.push(src, b.ports // 2 + turn[src], MAX_TLP_CELLS)

    await bench.run(200, crossing)
    bench.start_window()
    await bench.run(1000, crossing)
    rates = report(bench, "crossing 9-cell")
    half = bench.ports // 2
    dut._log.info("crossing: outputs %d and %d carry %.3f and %.3f cells per cycle",
                  half, half + 1, rates[half], rates[half + 1])
    await bench.drain()


@cocotb.test()
async def one_cell_tlps(dut):
    """One-cell TLPs: an input starts a new TLP every cycle when its TLPs alternate outputs."""
    bench = await start(dut, 7)
    bench.read_delay = 1
    half = bench.ports // 2
    turn = [0] * bench.ports

    def alternate(b):
        for src in range(half):
            while b.queued(src) < 6:
                turn[src] ^= 1
                b.push(src, 2 * src + turn[src], 1)

    await bench.run(100, alternate)
    counts = list(bench.grants_by_input)
    bench.start_window()
    await bench.run(600, alternate, "one-cell")
    grants = [a - b for a, b in zip(bench.grants_by_input, counts)][:half]
    rates = report(bench, "one-cell, alternating outputs")
    dut._log.info("one-cell: grants per input over 600 cycles %s", grants)
    assert min(grants) >= 594, f"an input missed grants: {grants}"
    assert min(rates) >= 0.49
    await bench.drain()

    dut._log.info("one-cell: every input to one output")
    traffic = keep_queued(6, lambda b, s: (s + 1) % b.ports, lambda b: 1)
    counts = list(bench.grants_by_input)
    await bench.run(600, traffic)
    grants = [a - b for a, b in zip(bench.grants_by_input, counts)]
    dut._log.info("one-cell, one output per input: grants per input over 600 cycles %s", grants)
    assert min(grants) >= 594, f"an input missed grants: {grants}"

    dut._log.info("one-cell: each input changes output every TLP")
    counts = list(bench.grants_by_input)

    def spread(b):
        for src in range(b.ports):
            while b.queued(src) < 6:
                turn[src] ^= 1
                b.push(src, (src + 1 + turn[src]) % b.ports, 1)

    await bench.run(600, spread)
    grants = [a - b for a, b in zip(bench.grants_by_input, counts)]
    dut._log.info("one-cell spread: grants per input over 600 cycles %s", grants)
    assert min(grants) >= 594, f"an input was starved: {grants}"
    await bench.drain()

    # A decision for the pair granted the cycle before is dropped when its queue is now empty
    dut._log.info("one-cell: at most one TLP per queue")
    dropped = [0]

    def single(b):
        issue = int(b.dut.u_dut.issue.value)
        dropped[0] += bin(issue & ~int(b.dut.o_grant.value)).count("1")
        for src in range(b.ports):
            dst = b.rng.randrange(b.ports)
            if b.queued(src) < 2 and not b.fifos[src][dst]:
                b.push(src, dst, 1)

    counts = list(bench.grants_by_input)
    await bench.run(600, single)
    grants = [a - b for a, b in zip(bench.grants_by_input, counts)]
    dut._log.info("one-cell single: %d decisions dropped at issue, grants per input %s", dropped[0], grants)
    assert dropped[0] > 0, "no decision was dropped, the case was not reached"
    await bench.drain()

    # Two granted TLPs per input cover a read delay of one cycle, so a delay of two caps the rate
    bench.read_delay = 2
    counts = list(bench.grants_by_input)
    await bench.run(600, alternate)
    grants = [a - b for a, b in zip(bench.grants_by_input, counts)][:half]
    dut._log.info("one-cell, first cell two cycles after the grant: grants per input over 600 cycles %s", grants)
    assert min(grants) >= 396, f"an input missed grants: {grants}"
    await bench.drain()


@cocotb.test()
async def ready_gaps(dut):
    """Heavy random gaps on the cell inputs under uniform load."""
    bench = await start(dut, 8)
    bench.gap_prob = 0.5
    await bench.run(2000, random_load(0.08, 8), "gaps")
    report(bench, "gaps")
    await bench.drain(6000)


@cocotb.test()
async def enable_low(dut):
    """The enable drops mid-traffic: granted TLPs finish, nothing new is granted, the plane goes idle."""
    bench = await start(dut, 9)
    traffic = keep_queued(6, lambda b, s: b.rng.randrange(b.ports), lambda b: b.rng.randint(1, MAX_TLP_CELLS))
    await bench.run(800, traffic)
    bench.enable = 0
    dut._log.info("enable low at cycle %d with %d TLPs in flight", bench.cycle, bench.pending())
    idle_at = None
    for step in range(300):
        await bench.step(traffic)
        if idle_at is None and int(dut.o_idle.value):
            idle_at = step
    assert idle_at is not None, "plane never went idle with the enable low"
    dut._log.info("idle %d cycles after the enable dropped", idle_at)
    assert idle_at <= 2 * 2 * MAX_TLP_CELLS + 8
    bench.enable = 1
    await bench.run(800, traffic)
    await bench.drain()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under load, with requests in the first cycle after reset."""
    bench = await start(dut, 10)
    bench.gap_prob = 0.2
    traffic = keep_queued(6, lambda b, s: b.rng.randrange(b.ports), lambda b: b.rng.randint(1, MAX_TLP_CELLS))
    for round_ in range(3):
        await bench.run(500 + 37 * round_, traffic)
        dut._log.info("reset round %d at cycle %d with %d TLPs in flight", round_, bench.cycle, bench.pending())
        await bench.reset(2 + round_, traffic)
        assert bench.pending(), "no traffic queued in the first cycle after reset"
    await bench.run(500, traffic)
    await bench.drain()
    await RisingEdge(dut.i_clk)


@cocotb.test()
async def credit_pause(dut):
    """Random credit return on every output under back-to-back 1- and 9-cell TLPs."""
    bench = await start(dut, 11)
    bench.read_delay = 1
    bench.credit_prob = [bench.rng.choice((0.1, 0.3, 0.6, 0.9, 1.0)) for _ in range(bench.ports)]
    dut._log.info("credit pause: return chance per output %s", bench.credit_prob)
    size = [0] * bench.ports

    def mixed(b):
        for src in range(b.ports):
            while b.queued(src) < 6:
                size[src] ^= 1
                b.push(src, b.rng.randrange(b.ports), MAX_TLP_CELLS if size[src] else 1)

    await bench.run(3000, mixed, "credit pause")
    report(bench, "credit pause")
    dut._log.info("credit pause: %d input cycles paused for want of a credit", bench.paused)
    assert bench.paused > 0, "no connection was paused, the case was not reached"

    dut._log.info("credit pause: half the outputs stop returning credits for 400 cycles")
    stopped = list(bench.credit_prob)
    for e in range(0, bench.ports, 2):
        bench.credit_prob[e] = 0.0
    await bench.run(400, mixed)
    bench.credit_prob = stopped
    await bench.run(1000, mixed)

    dut._log.info("credit pause: one-cell TLPs to one output each, credits at random")
    traffic = keep_queued(6, lambda b, s: (s + 1) % b.ports, lambda b: 1)
    await bench.run(1000, traffic)
    bench.credit_prob = [1.0] * bench.ports
    await bench.drain()


@cocotb.test()
async def credit_starvation_case(dut):
    """The review case with output 1 returning a credit only every third cycle."""
    bench = await start(dut, 12)
    period = 3
    bench.credit_period[1] = period
    second = max(2, bench.ports // 4)
    bound = AGE_LIMIT + 2 * MAX_TLP_CELLS * period + 8
    worst = 0
    for offset in range(0, MAX_TLP_CELLS, 2):
        bench.max_wait = 0
        started = bench.cycle

        def streams(b):
            while b.queued(0) < 4:
                b.push(0, 1, MAX_TLP_CELLS)
            if b.cycle - started >= offset:
                while len(b.fifos[second][second + 1]) < 4:
                    b.push(second, second + 1, MAX_TLP_CELLS)
                if not b.fifos[second][1] and b.cycle - started > 40:
                    b.push(second, 1, MAX_TLP_CELLS)

        await bench.run(400, streams)
        dut._log.info("paused review case offset %d: longest wait %d cycles, %d->1 TLPs %d",
                      offset, bench.oldest_wait(), second, bench.seq[second][1])
        worst = max(worst, bench.oldest_wait())
        await bench.drain()
    dut._log.info("paused review case: worst wait %d cycles against a bound of %d", worst, bound)
    assert worst <= bound, f"a TLP waited {worst} cycles"


# Cells a cycle that one plane must carry with 9-cell TLPs: four planes at 97% of line rate,
# and three planes at 95% with one disabled
PLANE_NEED_FOUR = 10.5
PLANE_NEED_THREE = 12.8


@cocotb.test()
async def saturated_throughput(dut):
    """Sixteen inputs with 9-cell TLPs to random outputs, output credits returned at random."""
    bench = await start(dut, 13)
    bench.credit_prob = [bench.rng.uniform(0.85, 1.0) for _ in range(bench.ports)]
    dut._log.info("saturated: credit return chance per output %s",
                  " ".join(f"{p:.2f}" for p in bench.credit_prob))
    for depth in (2, 4, 8):
        traffic = keep_queued(depth, lambda b, s: b.rng.randrange(b.ports), lambda b: MAX_TLP_CELLS)
        await bench.run(300, traffic)
        bench.start_window()
        idle_in, idle_out, cycles = 0, 0, 2000
        for _ in range(cycles):
            await bench.step(traffic)
            ready = int(dut.o_cell_ready.value)
            for i in range(bench.ports):
                if not (ready >> i) & 1 and any(bench.fifos[i]):
                    idle_in += 1
            for e in range(bench.ports):
                if bench.out_tlp[e] is None and any(bench.fifos[i][e] for i in range(bench.ports)):
                    idle_out += 1
        total = sum(bench.window_cells) / bench.window_cycles
        dut._log.info("saturated, %d TLPs queued per input: %.2f cells a cycle on the plane "
                      "(%.2f per output); inputs idle with a request %.0f%%, outputs %.0f%%",
                      depth, total, total / bench.ports,
                      100.0 * idle_in / (cycles * bench.ports), 100.0 * idle_out / (cycles * bench.ports))
        if bench.ports == 16:
            dut._log.info("saturated, %d TLPs queued per input: %s the %.1f cells a cycle for four planes, "
                          "%s the %.1f for three", depth,
                          "meets" if total >= PLANE_NEED_FOUR else "misses", PLANE_NEED_FOUR,
                          "meets" if total >= PLANE_NEED_THREE else "misses", PLANE_NEED_THREE)
        assert total > 0.4 * bench.ports, f"plane carried only {total:.2f} cells a cycle"
        await bench.drain()


# Grants a cycle that one plane must issue for the 64-byte read run, 1.3 TLPs a cycle per port
# spread over four planes
PLANE_NEED_SMALL = 5.3


@cocotb.test()
async def small_tlp_throughput(dut):
    """Sixteen inputs with 1- and 3-cell TLPs to random outputs, output credits returned at random."""
    bench = await start(dut, 14)
    bench.credit_prob = [bench.rng.uniform(0.85, 1.0) for _ in range(bench.ports)]
    traffic = keep_queued(4, lambda b, s: b.rng.randrange(b.ports), lambda b: b.rng.choice((1, 3)))
    await bench.run(300, traffic)
    bench.start_window()
    counts = list(bench.grants_by_input)
    swaps, cycles = 0, 2000
    for _ in range(cycles):
        await bench.step(traffic)
        swaps += bin(int(dut.u_dut.swap.value)).count("1")
    grants = sum(a - b for a, b in zip(bench.grants_by_input, counts)) / cycles
    total = sum(bench.window_cells) / bench.window_cycles
    dut._log.info("small TLPs, 4 queued per input: %.2f grants and %.2f cells a cycle on the plane, "
                  "%d outputs served out of grant order", grants, total, swaps)
    if bench.ports == 16:
        dut._log.info("small TLPs: %s the %.1f grants a cycle of the 64-byte read run",
                      "meets" if grants >= PLANE_NEED_SMALL else "misses", PLANE_NEED_SMALL)
    assert grants > 0.2 * bench.ports, f"plane issued only {grants:.2f} grants a cycle"
    assert swaps > 0, "no output was served out of grant order, the case was not reached"
    await bench.drain()


def one_pair(src, dst, depth):
    """Keep one input's queue for one output topped up with one-cell TLPs."""

    def traffic(bench):
        while len(bench.fifos[src][dst]) < depth:
            bench.push(src, dst, 1)

    return traffic


async def pair_rate(bench, src, dst, cycles=600):
    """Grants a cycle of one pair with back-to-back one-cell TLPs, and cells a cycle at its output."""
    traffic = one_pair(src, dst, 6)
    await bench.run(100, traffic)
    before = bench.grants_by_input[src]
    bench.start_window()
    await bench.run(cycles, traffic)
    grants = bench.grants_by_input[src] - before
    await bench.drain()
    return grants, grants / cycles


@cocotb.test()
async def one_pair_rate(dut):
    """One input sends back-to-back one-cell TLPs to one output: a grant every cycle."""
    bench = await start(dut, 15)
    src, dst = 1, 2
    bench.read_delay = 1
    grants, rate = await pair_rate(bench, src, dst)
    dut._log.info("one pair, first cell a cycle after the grant: %d grants in 600 cycles, %.2f a cycle",
                  grants, rate)
    assert grants >= 594, f"one pair reached only {grants} grants in 600 cycles"

    # Report how the rate falls with the reader's delay; two granted TLPs per input cover a
    # delay of one cycle only
    for delay, back_to_back in ((2, None), (2, 3), (3, None)):
        bench.read_delay = delay
        bench.back_to_back_delay = back_to_back
        grants, rate = await pair_rate(bench, src, dst)
        dut._log.info("one pair, first cell %d cycles after the grant (%s after a grant in the cycle "
                      "before): %d grants in 600 cycles, %.2f a cycle", delay,
                      back_to_back if back_to_back is not None else delay, grants, rate)
        floor = min(600, 600 * PLANE_GRANTS // (max(delay, back_to_back or 0) + 1)) - 6
        assert grants >= floor, f"one pair fell below {floor} grants in 600 cycles: {grants}"


# Known issue: an input holds at most two granted TLPs until their last cells are taken, and
# the ingress reader presents the first cell of a one-cell stream three cycles after its grant,
# so one pair is capped at half a TLP a cycle. Four granted TLPs per input cover that delay.
@cocotb.test(expect_fail=PLANE_GRANTS < 4)
async def one_pair_reader_delay(dut):
    """One pair at one TLP a cycle with the ingress reader's delay of three cycles."""
    bench = await start(dut, 16)
    bench.read_delay = 3
    grants, rate = await pair_rate(bench, 1, 2)
    dut._log.info("one pair with the reader's delays: %d grants in 600 cycles, %.2f a cycle", grants, rate)
    assert grants >= 594, f"one pair reached only {grants} grants in 600 cycles"
