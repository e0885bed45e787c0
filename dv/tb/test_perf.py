# Throughput and latency measurements

import random

import cocotb

from model import tlp as T
from tb import harness as H
from tb import regs as R
from tb.harness import Harness
from tb.stages import StageMonitor
from tb.traffic import (LINE_RATE_BYTES, PAYLOAD, WRITE_BYTES, derangements, line_rate_write,
                        uniform_destinations)

WARM_UP = 2000
WINDOW = 20000
SLICE = 1000
REG_PROF_WINDOW = R.reg("PROF_WINDOW")
REG_NOTICE_VENDOR_ID = R.reg("NOTICE_VENDOR_ID")
VENDOR_ID = 0x1AB4
PLANE_DISABLED = 2


async def disable_plane(h, plane, limit=2000):
    """Clear one plane's enable and wait until the balancer reports it disabled."""
    await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~(1 << plane))
    begin = h.cycle
    while h.cycle - begin < limit:
        state = await h.reg_read(H.REG_PLANE_STATE)
        if (state >> (2 * plane)) & 3 == PLANE_DISABLED:
            h.log.info("plane %d disabled %d cycles after its enable was cleared", plane, h.cycle - begin)
            return True
        await h.cycles(16)
    h.fail(f"plane {plane} not disabled within {limit} cycles, PLANE_STATE {state:#x}")
    return False


async def all_to_all(dut, disabled_plane=None, adaptive=False, stagger=False, window=WINDOW):
    """Offer 256-byte posted writes from every port at line rate, each to a random other port."""
    h = Harness(dut)
    await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    if adaptive:
        await h.reg_write(REG_NOTICE_VENDOR_ID, VENDOR_ID)
        await h.reg_write(H.REG_VC_POLICY, 1)
    if disabled_plane is not None:
        await disable_plane(h, disabled_plane)
    h.watchdog_limit = 20000

    # Draw every write's egress from the other ports with a fixed seed
    rng = random.Random(h.seed)
    per_port = int((WARM_UP + window + 500) * LINE_RATE_BYTES / WRITE_BYTES) + 16
    if stagger:
        steps = derangements(rng, h.num_ports, per_port)
        targets = [[step[src] for step in steps] for src in range(h.num_ports)]
    else:
        targets = [uniform_destinations(rng, h.num_ports, src, per_port) for src in range(h.num_ports)]
    for src in range(h.num_ports):
        controller = h.controllers[src]
        controller.rate = LINE_RATE_BYTES
        for i, dst in enumerate(targets[src]):
            controller.send(line_rate_write(h, src, dst, i))
    h.log.info("queued %d writes per port to random destinations%s, offered at %.2f bytes a cycle "
               "(%.5f writes a cycle)", per_port, ", a derangement at every step" if stagger else "",
               LINE_RATE_BYTES, LINE_RATE_BYTES / WRITE_BYTES)

    # Count deliveries per slice of the window
    start = h.cycle + WARM_UP
    stop = start + window
    slices = [0] * (window // SLICE)

    def count(entry, cycle):
        if start <= cycle < stop:
            slices[(cycle - start) // SLICE] += 1
    h.scoreboard.on_delivery = count
    stalls = [0]

    def count_stalls(cycle):
        if start <= cycle < stop:
            stalls[0] += sum(1 for c in h.controllers if c.blocked is not None)
    h.cycle_hooks.append(count_stalls)
    monitor = StageMonitor(h, window=2000, start=start)
    monitor.begin()
    slice_offered = h.num_ports * SLICE * LINE_RATE_BYTES / WRITE_BYTES
    await h.cycles(start - h.cycle)
    h.log.info("cycle %d: warm-up done, %d TLPs delivered", h.cycle, sum(h.scoreboard.delivered.values()))
    for index in range(len(slices)):
        await h.cycles(SLICE)
        if index:
            h.log.info("slice %d (cycles %d to %d of the window): delivered %.2f%% of offered load",
                       index - 1, (index - 1) * SLICE, index * SLICE, 100 * slices[index - 1] / slice_offered)
    monitor.finish()
    await h.cycles(1)
    h.log.info("slice %d (cycles %d to %d of the window): delivered %.2f%% of offered load",
               len(slices) - 1, window - SLICE, window, 100 * slices[-1] / slice_offered)
    h.cycle_hooks.clear()
    h.log.info("senders waited for ingress credits in %.1f%% of port cycles of the window",
               100 * stalls[0] / (h.num_ports * window))
    shares = [count / slice_offered for count in slices]
    h.log.info("delivered per %d-cycle slice: lowest %.2f%%, highest %.2f%%", SLICE, 100 * min(shares),
               100 * max(shares))
    fraction = sum(slices) / (h.num_ports * window * LINE_RATE_BYTES / WRITE_BYTES)

    # Drop what the senders still hold, then let the switch empty
    for controller in h.controllers:
        controller.queue.clear()
    await h.wait_idle(limit=60000)
    return h, fraction


@cocotb.test()
async def test_all_to_all_line_rate(dut):
    """All-to-all 256-byte posted writes at line rate on every port, all planes enabled."""
    h, fraction = await all_to_all(dut)
    h.log.info("all-to-all delivered fraction, all planes: %.2f%% (target 97%%)", 100 * fraction)
    h.check(fraction >= 0.97, f"delivered {100 * fraction:.2f}% of offered load, target 97%")
    h.finish()


async def one_plane_disabled(dut, plane):
    h, fraction = await all_to_all(dut, disabled_plane=plane)
    h.log.info("all-to-all delivered fraction, plane %d disabled: %.2f%% (target 95%%)", plane, 100 * fraction)
    h.check(fraction >= 0.95, f"plane {plane} disabled: delivered {100 * fraction:.2f}%, target 95%")
    h.finish()


# Known issue: with one plane disabled the switch delivers 87.3% to 87.5% of the offered load
# against 95%, and 85.6% to 89.7% in each 1,000-cycle slice. A plane port must carry 0.84 cells a
# cycle, but carries about 0.74 of random 9-cell TLPs. A plane holds a connection for a whole TLP
# and matches the next pair five cells ahead, so an input spends about 8.5% of its cycles waiting
# for the output it was matched to, 8% requesting only busy or matched outputs and 5% connected
# with no cell from its reader.
@cocotb.test(expect_fail=True)
async def test_all_to_all_plane0_disabled(dut):
    await one_plane_disabled(dut, 0)


@cocotb.test()
async def test_all_to_all_adaptive(dut):
    """All-to-all 256-byte posted writes at line rate with VC0 in adaptive mode."""
    h, fraction = await all_to_all(dut, adaptive=True)
    h.log.info("all-to-all delivered fraction, adaptive: %.2f%% (target 97%%)", 100 * fraction)
    h.check(fraction >= 0.97, f"adaptive: delivered {100 * fraction:.2f}% of offered load, target 97%")
    h.finish()


@cocotb.test()
async def test_all_to_all_staggered(dut):
    """The same load with the ports' i-th writes sent to distinct egresses.

    The destinations of every step are a random derangement of the ports, so each port's
    egress stays uniform over the other ports while no two ports pick the same one at once.
    """
    h, fraction = await all_to_all(dut, stagger=True)
    h.log.info("all-to-all delivered fraction, staggered destinations: %.2f%% (target 97%%)", 100 * fraction)
    h.check(fraction >= 0.97, f"staggered: delivered {100 * fraction:.2f}% of offered load, target 97%")
    h.finish()


# Known issue: as with plane 0 disabled.
@cocotb.test(expect_fail=True)
async def test_all_to_all_plane1_disabled(dut):
    await one_plane_disabled(dut, 1)


# Known issue: as with plane 0 disabled.
@cocotb.test(expect_fail=True)
async def test_all_to_all_plane2_disabled(dut):
    await one_plane_disabled(dut, 2)


# Known issue: as with plane 0 disabled.
@cocotb.test(expect_fail=True)
async def test_all_to_all_plane3_disabled(dut):
    await one_plane_disabled(dut, 3)


PROFILER_WINDOW = 2048
HOT_WINDOWS = 6
HOT_SOURCE, HOT_TARGET = 1, 2


async def hot_domain(dut, adaptive):
    """One domain at line rate to one egress over a 50% uniform background."""
    h = Harness(dut)
    await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    await h.reg_write(REG_NOTICE_VENDOR_ID, VENDOR_ID)
    await h.reg_write(H.REG_VC_POLICY, 1 if adaptive else 0)
    h.watchdog_limit = 20000
    windows = HOT_WINDOWS
    cycles = windows * PROFILER_WINDOW

    # Build the hot stream and the background on every port but the hot ingress
    rng = random.Random(h.seed)
    streams = []
    for src in range(h.num_ports):
        hot = src == HOT_SOURCE
        rate = LINE_RATE_BYTES if hot else LINE_RATE_BYTES / 2
        count = int(cycles * rate / WRITE_BYTES) + 16
        if hot:
            targets = [HOT_TARGET] * count
        else:
            targets = uniform_destinations(rng, h.num_ports, src, count, excluded=(HOT_TARGET,))
        streams.append((rate, [line_rate_write(h, src, dst, i) for i, dst in enumerate(targets)]))

    # Restart the profiler's window count just before the stream starts
    await h.reg_write(REG_PROF_WINDOW, 0)
    await h.reg_write(REG_PROF_WINDOW, PROFILER_WINDOW)
    start = h.cycle
    for src, (rate, writes) in enumerate(streams):
        h.controllers[src].rate = rate
        for raw in writes:
            h.controllers[src].send(raw)
    h.log.info("profiler window restarted and traffic started at cycle %d: port %d to port %d at line rate, "
               "the other ports at half line rate to random ports but port %d", start, HOT_SOURCE, HOT_TARGET,
               HOT_TARGET)

    # Hot-domain bytes per profiler window and the first cycle it runs above 90%
    per_window = [0] * (windows + 4)
    recent = []
    first_fast = [None]

    def count(entry, cycle):
        if entry.ingress == HOT_SOURCE and entry.egress == HOT_TARGET:
            per_window[(cycle - start) // PROFILER_WINDOW] += len(entry.raw) + 8
            recent.append(cycle)
            while recent and recent[0] < cycle - 256:
                recent.pop(0)
            if first_fast[0] is None and len(recent) * WRITE_BYTES >= 0.9 * LINE_RATE_BYTES * 256:
                first_fast[0] = cycle - start
    h.scoreboard.on_delivery = count
    monitor = StageMonitor(h, window=PROFILER_WINDOW, start=start)
    monitor.begin()
    for index in range(windows):
        await h.cycles(start + (index + 1) * PROFILER_WINDOW + 1 - h.cycle)
        h.log.info("profiler window %d: hot domain at %.1f%% of line rate", index,
                   100 * per_window[index] / (LINE_RATE_BYTES * PROFILER_WINDOW))
    monitor.finish()
    for controller in h.controllers:
        controller.queue.clear()
    await h.wait_idle(limit=60000)
    shares = [bytes_ / (LINE_RATE_BYTES * PROFILER_WINDOW) for bytes_ in per_window[:windows]]
    return h, shares, first_fast[0]


@cocotb.test()
async def test_hot_domain_adaptive(dut):
    """The hot domain reaches 90% of line rate from the second profiler window on (DR-13, DR-15)."""
    h, shares, first_fast = await hot_domain(dut, adaptive=True)
    h.log.info("hot domain, adaptive: share of line rate per profiler window %s",
               " ".join(f"{100 * s:.1f}%" for s in shares))
    h.log.info("hot domain first above 90%% over 256 cycles at cycle %s of the run", first_fast)
    worst = min(shares[1:])
    h.check(worst >= 0.90, f"hot domain ran at {100 * worst:.1f}% of line rate from the second window on, "
                           f"target 90%")
    h.finish()


@cocotb.test()
async def test_hot_domain_pinned(dut):
    """The same run in pinned mode, printed for contrast."""
    h, shares, _ = await hot_domain(dut, adaptive=False)
    h.log.info("hot domain, pinned: share of line rate per profiler window %s",
               " ".join(f"{100 * s:.1f}%" for s in shares))
    h.finish()


# Known issue: p99 is 425 cycles (p50 81) against 160, because the queues of (plane, ingress,
# egress) pairs saturate on the primary planes.
@cocotb.test(expect_fail=True)
async def test_read_latency_p99(dut):
    """64-byte reads at 70% uniform load in adaptive mode, p99 latency against 160 cycles (DR-12)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.reg_write(0x0068, 0x1AB4)
    await h.reg_write(H.REG_VC_POLICY, 1)
    for controller in h.controllers:
        controller.rate = LINE_RATE_BYTES
    completion_bytes = 12 + 64 + 8
    chance = 0.7 * LINE_RATE_BYTES / completion_bytes
    tags = [0] * h.num_ports
    warm_up, measured = 2000, 10000
    start = h.cycle

    def issue(cycle):
        if cycle - start >= warm_up + measured:
            return
        for src in range(h.num_ports):
            if h.rng.random() < chance:
                dst = h.rng.choice([d for d in range(h.num_ports) if d != src])
                tags[src] = (tags[src] + 1) % 256
                h.read(src, dst, h.rng.randrange(0, 0x10000, 64), 64, tag=tags[src])
    h.cycle_hooks.append(issue)
    await h.cycles(warm_up)
    h.scoreboard.latencies.clear()
    monitor = StageMonitor(h, window=2000)
    monitor.begin()
    await h.cycles(measured)
    h.cycle_hooks.clear()
    monitor.finish()

    # TLPs still inside at the end count with the time they have waited so far, a lower bound
    end = h.cycle
    delivered = [latency for _, _, _, latency in h.scoreboard.latencies]
    waiting = [end - entry.first_in for bucket in h.scoreboard.pending.values() for queue in bucket.values()
               for entry in queue if entry.first_in >= start + warm_up and not entry.optional]
    latencies = sorted(delivered + waiting)
    p99 = latencies[int(0.99 * (len(latencies) - 1))] if latencies else None
    h.log.info("64-byte reads at 70%% load: %d TLPs delivered in the window and %d still inside at its end, "
               "p50 %s, p99 %s cycles (target 160)", len(delivered), len(waiting),
               latencies[len(latencies) // 2] if latencies else None, p99)
    h.check(p99 is not None and p99 <= 160, f"p99 latency {p99} cycles, target 160")

    # Drop what the senders still hold, then let the switch empty
    for controller in h.controllers:
        controller.queue.clear()
    await h.wait_idle(limit=60000)
    h.finish()


RESV_SEQ = 5
RESV_NCELLS = 1
RESV_RSP_SEQ = 0
SEQ_MASK = 0xFFF
RESEQ_FLOOR = 16
DATA_CLASS_CAP = 13


@cocotb.test()
async def test_single_stream_reservations(dut):
    """One stream alone at line rate: how many cells it holds reserved, and how long, against its rate.

    The floor of 16 cells and the posted class cap of 13 shared cells let it hold two 9-cell TLPs.
    """
    from tb.stages import read, bit, RESV_REQ_VALID, RESV_RSP_VALID, RESV_RSP_GRANT, CELL_VALID
    h = Harness(dut)
    await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    h.watchdog_limit = 20000
    source, target = HOT_SOURCE, HOT_TARGET
    controller = h.controllers[source]
    controller.rate = LINE_RATE_BYTES
    tlp_bytes = 16 + PAYLOAD + 8
    cycles = 4000
    for i in range(int(cycles * LINE_RATE_BYTES / tlp_bytes) + 16):
        address = h.pref_window(target) + (i * PAYLOAD) % 0x100000
        controller.send(T.mem_write(address, bytes([i & 0xFF]) * PAYLOAD, h.port_id(source), tag=i % 256))

    # Reserved cells of the stream: granted at the egress, less the cells its reorder buffer has released
    top = dut.u_switch
    request = top.g_port[source].u_seq.o_resv_req[target]
    answer = top.g_port[target].u_reseq.o_resv_rsp[source]
    released = [top.g_port[target].u_reseq.o_tx_cell[c] for c in range(4)]
    asked = {}
    counts = {"requests": 0, "grants": 0, "denies": 0, "held": 0, "max": 0, "cycles": 0, "cells": 0,
              "held_sum": 0, "measured_cells": 0}
    histogram = [0] * 8
    start = h.cycle

    def sample(cycle):
        value = read(request)
        if bit(value, RESV_REQ_VALID):
            counts["requests"] += 1
            asked[(value >> RESV_SEQ) & SEQ_MASK] = (value >> RESV_NCELLS) & 0xF
        value = read(answer)
        if bit(value, RESV_RSP_VALID):
            seq = value & SEQ_MASK
            if bit(value, RESV_RSP_GRANT):
                counts["grants"] += 1
                counts["held"] += asked.get(seq, 9)
            else:
                counts["denies"] += 1
        out = sum(bit(read(cell), CELL_VALID) for cell in released)
        counts["held"] -= out
        counts["cells"] += out
        if cycle - start > 500:
            counts["cycles"] += 1
            counts["held_sum"] += counts["held"]
            counts["measured_cells"] += out
            counts["max"] = max(counts["max"], counts["held"])
            histogram[min(counts["held"] // 9, 7)] += 1
    h.cycle_hooks.append(sample)
    await h.cycles(cycles)
    h.cycle_hooks.remove(sample)
    controller.queue.clear()
    share = counts["cells"] * 32 / (cycles * LINE_RATE_BYTES)
    h.log.info("single stream %d->%d: %d reservation requests, %d granted, %d denied", source, target,
               counts["requests"], counts["grants"], counts["denies"])
    h.log.info("single stream: cells reserved and not yet released, most %d; cycles holding 0-8, 9-17, 18-26, "
               "27+ cells: %s", counts["max"], " ".join(str(v) for v in histogram[:3] + [sum(histogram[3:])]))
    h.log.info("single stream: about %.1f%% of line rate released (cells of 32 bytes)", 100 * share)
    rate = counts["measured_cells"] / max(counts["cycles"], 1)
    held = counts["held_sum"] / max(counts["cycles"], 1)
    h.log.info("single stream after warm-up: %.2f cells a cycle released, %.1f cells reserved on average, so a "
               "reservation is held %.0f cycles from grant to release; line rate (2.53 cells a cycle) would need "
               "%.0f cells reserved", rate, held, held / max(rate, 1e-9), 2.53 * held / max(rate, 1e-9))
    h.check(counts["max"] >= 2 * 9, f"the stream never held two 9-cell TLPs, though its floor of {RESEQ_FLOOR} "
                                    f"and the class cap of {DATA_CLASS_CAP} allow three")
    await h.wait_idle(limit=60000)
    h.finish()
