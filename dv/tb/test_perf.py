# Throughput and latency measurements

import cocotb

from model import tlp as T
from tb import harness as H
from tb.harness import Harness

LINE_RATE_BYTES = 78.75
WARM_UP = 2000
WINDOW = 20000
PAYLOAD = 256


async def all_to_all(dut, disabled_plane=None):
    """Offer 256-byte posted writes from every port to every other port at line rate."""
    h = Harness(dut)
    await h.start()
    h.attach_agents(responders=False)
    await h.configure()
    if disabled_plane is not None:
        await h.reg_write(H.REG_PLANE_ENABLE, 0xF & ~(1 << disabled_plane))
        await h.cycles(200)
    h.watchdog_limit = 20000

    # Queue enough writes for the warm-up and the window at line rate
    tlp_bytes = 16 + PAYLOAD + 8
    per_port = int((WARM_UP + WINDOW + 500) * LINE_RATE_BYTES / tlp_bytes) + 16
    for src in range(h.num_ports):
        controller = h.controllers[src]
        controller.rate = LINE_RATE_BYTES
        destinations = [d for d in range(h.num_ports) if d != src]
        for i in range(per_port):
            dst = destinations[i % len(destinations)]
            address = h.address_of(dst, (i * PAYLOAD) % 0x100000)
            if dst != h.model.upstream:
                address = h.pref_window(dst) + (i * PAYLOAD) % 0x100000
            raw = T.mem_write(address, bytes([i & 0xFF]) * PAYLOAD, h.port_id(src), tag=i % 256)
            controller.send(raw)
    h.log.info("queued %d writes per port, offered at %.2f bytes a cycle", per_port, LINE_RATE_BYTES)

    # Count deliveries inside the window
    counted = [0]
    start = h.cycle + WARM_UP
    stop = start + WINDOW
    h.scoreboard.on_delivery = lambda entry, cycle: counted.__setitem__(0, counted[0] + (start <= cycle < stop))
    while h.cycle < stop:
        await h.cycles(2000)
        h.log.info("cycle %d: %d TLPs delivered", h.cycle, sum(h.scoreboard.delivered.values()))
    offered = h.num_ports * WINDOW * LINE_RATE_BYTES / tlp_bytes
    fraction = counted[0] / offered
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


@cocotb.test()
async def test_all_to_all_plane0_disabled(dut):
    await one_plane_disabled(dut, 0)


@cocotb.test()
async def test_all_to_all_plane1_disabled(dut):
    await one_plane_disabled(dut, 1)


@cocotb.test()
async def test_all_to_all_plane2_disabled(dut):
    await one_plane_disabled(dut, 2)


@cocotb.test()
async def test_all_to_all_plane3_disabled(dut):
    await one_plane_disabled(dut, 3)
