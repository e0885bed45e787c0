# Per-port statistics against the testbench's own counts

import struct

import cocotb

from model import tlp as T
from tb import harness as H
from tb import regs as R
from tb.harness import Harness
from tb.traffic import TrafficGenerator

COUNTERS = ("RX_TLPS", "RX_DWORDS", "RX_DROPS", "TX_TLPS", "TX_DWORDS", "TX_DROPS")
WRAP = 1 << 32


class StatsModel:
    """Counts per port what the link partners sent and received, from a base taken at a clear."""

    def __init__(self, h):
        self.h = h
        self.overflows = [0] * h.num_ports
        self.cut_dwords = [0] * h.num_ports
        self.discards = [0] * h.num_ports
        self.rebase()

    def snapshot(self):
        h = self.h
        values = {}
        for port, controller in enumerate(h.controllers):
            values[(port, "RX_TLPS")] = controller.sent_tlps
            values[(port, "RX_DWORDS")] = controller.sent_bytes // 4 - self.cut_dwords[port]
            values[(port, "RX_DROPS")] = h.scoreboard.port_routes[(port, "dropped")] + self.overflows[port]
            values[(port, "TX_TLPS")] = controller.received_tlps
            values[(port, "TX_DWORDS")] = controller.received_bytes // 4
            values[(port, "TX_DROPS")] = self.discards[port]
        return values

    def rebase(self):
        self.base = self.snapshot()

    def expected(self):
        now = self.snapshot()
        return {key: (now[key] - self.base[key]) % WRAP for key in now}


async def read_all(h):
    values = {}
    for port in range(h.num_ports):
        for name in COUNTERS:
            values[(port, name)] = await h.reg_read(R.stats(port, name))
    return values


async def compare(h, model, label):
    await h.cycles(8)
    seen = await read_all(h)
    expected = model.expected()
    wrong = [f"port {p} {name}: {seen[(p, name)]}, expected {expected[(p, name)]}"
             for (p, name) in sorted(expected) if seen[(p, name)] != expected[(p, name)]]
    for text in wrong[:12]:
        h.fail(f"{label}: {text}")
    totals = {name: sum(expected[(p, name)] for p in range(h.num_ports)) for name in COUNTERS}
    h.log.info("%s: %d counters checked, %d wrong; totals %s", label, len(expected), len(wrong), totals)


async def clear(h, model):
    await h.reg_write(R.reg("STATS_CTRL"), R.reg("STATS_CTRL_CLEAR_MASK"))
    model.rebase()


async def overflow_once(h, model, port, target):
    """Send one TLP past the advertised posted credits of a port and count it as dropped."""
    raw = T.mem_write(h.address_of(target, 0xF000), bytes(256), h.port_id(port), tag=0xEE)
    await h.overflow(port, target, raw)

    # No credit covers its data, so only its header cell is written and it counts as eight dwords
    model.overflows[port] += 1
    model.cut_dwords[port] += len(raw) // 4 - 8
    await h.cycles(40)
    h.controllers[target].set_hold(("ph", "pd"), False)


def errors_and_local(h, port):
    """Malformed, unsupported, poisoned, local and message TLPs from one port."""
    good = T.mem_write(h.address_of(0, 0x100), bytes(64), h.port_id(port), tag=1)
    h.controllers[port].send(struct.pack(">L", 0x03 << 24) + good[4:12])
    h.controllers[port].send(good[:-8])
    h.controllers[port].send(T.mem_write(h.window(port) + 0x40, bytes(16), h.port_id(port), tag=2))
    h.controllers[port].send(T.mem_read(h.window(port) + 0x80, 8, h.port_id(port), tag=3))
    h.controllers[port].send(T.completion(0x0500, h.port_id(port), 0x25, bytes(16)))
    h.controllers[port].send(T.message(T.MSG_ERR_COR, T.ROUTE_TO_RC, h.port_id(port), tag=4))
    h.controllers[port].send(T.mem_write(h.address_of(0, 0x300), bytes(range(32)), h.port_id(port),
                                         tag=5, ep=True))


@cocotb.test()
async def test_statistics(dut):
    """Every statistics counter after mixed traffic with errors and discards, and the clear.

    RX_DROPS counts every TLP that the ingress drops: malformed, overflow, posted requests and
    completions without a route, and silently dropped messages.
    """
    h = Harness(dut)
    overflow_port, overflow_target = h.pick_ports(2, 5)
    h.controllers[overflow_target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    await h.wait_idle()
    model = StatsModel(h)

    # A clear at rest leaves every counter at zero
    await clear(h, model)
    await compare(h, model, "after the clear")

    # Mixed traffic with backpressure, errors, local requests and messages
    for controller in h.controllers:
        controller.ready_chance = h.rng.choice([1.0, 0.7])
        controller.release_delay = h.rng.choice([4, 20])
    generator = TrafficGenerator(h, read_chance=0.25, ro_chance=0.1)
    generator.burst(250)
    for port in h.model.downstream_ports():
        errors_and_local(h, port)
    for i in range(8):
        h.cfg_write_nowait(H.INTERNAL_BUS << 8 | h.downstream(i) << 3, 0x0C, i)
    h.controllers[0].send(T.mem_read(0x4000_0000 + 0x10, 4, H.HOST_RID, tag=h.next_tag(0)))
    h.controllers[0].send(T.io_read(0x1000, H.HOST_RID, tag=h.next_tag(0)))
    generator.burst(150)
    await h.wait_idle(limit=100000)
    await compare(h, model, "mixed traffic")

    # One TLP beyond the credits of a port
    await overflow_once(h, model, overflow_port, overflow_target)
    await h.wait_idle(limit=100000)
    await compare(h, model, "receiver overflow")

    # Discards at an egress whose link goes down with TLPs queued
    target = h.downstream(-1)
    controller = h.controllers[target]
    controller.ready_chance = 0.0
    delivered = h.scoreboard.delivered[target]
    sent = 0
    for src in range(h.num_ports):
        if src == target:
            continue
        for i in range(6):
            h.write(src, target, 0x80 * i + 0x1000 * src, h.rng.choice([16, 128, 256]), tag=0x40 + i)
            h.read(src, target, 0x80 * i + 0x1000 * src, 16, tag=0x60 + i)
            sent += 2
    for _ in range(500):
        await h.cycles(8)
        if all(c.idle for c in h.controllers):
            break
    await h.cycles(200)
    controller.drop_link()
    await h.cycles(4)
    controller.ready_chance = 1.0
    await h.wait_idle(limit=100000)
    model.discards[target] += sent - (h.scoreboard.delivered[target] - delivered)
    h.log.info("port %d went down with %d of %d TLPs for it still inside", target,
               model.discards[target], sent)
    await compare(h, model, "egress link down")

    # The link returns and counting goes on; a clear at rest zeroes everything again
    await controller.start_link()
    generator.burst(150)
    await h.wait_idle(limit=100000)
    await compare(h, model, "after the link returned")
    await clear(h, model)
    await compare(h, model, "second clear")
    generator.burst(100)
    await h.wait_idle(limit=100000)
    await compare(h, model, "after the second clear")
    h.finish()
