# Core and management resets, each alone, under traffic

import struct

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from model import tlp as T
from model.credits import TYPES
from tb import harness as H
from tb import regs as R
from tb.beats import to_segments
from tb.controller import value_of
from tb.harness import Harness
from tb.traffic import TrafficGenerator
from model.routing import ROLE_DOWN, ROLE_ISW, ROLE_UP

TC_VC_ODD_ON_VC1 = 0xAA

# Management settings that a core reset must leave alone
KEPT = {"NOTICE_VENDOR_ID": 0x1AB4, "CONG_THRESHOLD": 0x0C0, "NOTICE_INTERVAL": 0x0321,
        "VC_WEIGHT": 0x23, "TOLERANCE": 0x2C, "EVENT_ENABLE": 0x20}

# Edges after the release at which o_hot_reset is still checked low
QUIET_EDGES = 16


def advertisement(h):
    """The credits every port advertises now, per port, type and VC."""
    return {port: {t: [value_of(h.controllers[port].fc_out[t][vc]) for vc in range(2)] for t in TYPES}
            for port in range(h.num_ports)}


async def initial_advertisement(h):
    """Read the advertisement of a core that has just left reset, and check that none is zero.

    The budgets behind it belong to the receive unit, so the tests compare later resets with
    this reading instead of a table of their own.
    """
    while not h.core_running(h.cycle):
        await RisingEdge(h.dut.i_clk)
    await ReadOnly()
    values = advertisement(h)
    await RisingEdge(h.dut.i_clk)
    for port, types in values.items():
        for t, counts in types.items():
            h.check(all(counts), f"port {port}: initial {t} advertisement {counts} holds a zero")
    h.log.info("initial advertisement of port 0: %s", values[0])
    return values


class ResetMonitor:
    """Checks the reset outputs at every edge, in the read-only phase before it.

    Values seen in the read-only phase of a cycle are those that the next edge samples, i_rst_n
    included, so edge e is the first one at which i_rst_n reads high after a core reset. With
    tree_edges set, o_hot_reset is also checked high at edges e to e + RST_TREE_CYCLES. With
    first_edge clear, o_tx_valid is not checked at the first edge at which i_rst_n reads low.
    """

    def __init__(self, h, initial=None, tree_edges=False, first_edge=True):
        self.h = h
        self.initial = initial
        self.tree_edges = tree_edges
        self.first_edge = first_edge
        self.core_cycles = 0
        self.mgmt_cycles = 0
        self.release_edges = []
        self.first_after_core = None
        self.edges_checked = 0
        self.hot_during_mgmt = 0
        self.running = True
        self.violations = []
        self.since_release = None
        cocotb.start_soon(self._run())

    def note(self, text):
        if len(self.violations) < 20:
            self.h.log.error("%s", text)
        self.violations.append(text)

    def _check_port(self, edge, label, port, hot_expected, tx_low):
        dut = self.h.dut
        hot = value_of(dut.o_hot_reset[port])
        if hot_expected is not None and hot != hot_expected:
            self.note(f"{label}: o_hot_reset[{port}] is {hot}, expected {int(hot_expected)}")
        if tx_low and value_of(dut.o_tx_valid[port]):
            self.note(f"{label}: o_tx_valid[{port}] high")

    async def _run(self):
        dut = self.h.dut
        tree = H.RST_TREE_CYCLES
        while self.running:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            edge = self.h.cycle + 1
            core = value_of(dut.i_rst_n)
            mgmt = value_of(dut.i_mgmt_rst_n)
            roles = self.h.model.roles
            if not core:
                first = self.since_release != -1
                self.core_cycles += 1
                self.since_release = -1
                for port in range(self.h.num_ports):
                    self._check_port(edge, f"edge {edge}, i_rst_n low", port, roles[port] != ROLE_UP,
                                     self.first_edge or not first)
            elif self.since_release is not None:
                self.since_release += 1
                k = self.since_release
                if k == 0:
                    self.release_edges.append(edge)
                label = f"edge e+{k} (e = {edge - k})"
                if k <= tree:
                    hot = roles if self.tree_edges else None
                else:
                    hot = [ROLE_UP] * len(roles)
                for port in range(self.h.num_ports):
                    self._check_port(edge, label, port, None if hot is None else hot[port] != ROLE_UP,
                                     k <= tree + 1)
                self.edges_checked += 1
                if k == tree + 1:
                    self.first_after_core = advertisement(self.h)
                    for port, types in (self.initial or {}).items():
                        for t in TYPES:
                            seen = self.first_after_core[port][t]
                            if seen != types[t]:
                                self.note(f"{label}: port {port} advertises {t} {seen}, "
                                          f"expected the initial {types[t]}")
                if k >= tree + 1 + QUIET_EDGES:
                    self.since_release = None
            if not mgmt:
                self.mgmt_cycles += 1
                if value_of(dut.o_pready):
                    self.note(f"edge {edge}: o_pready high during the management reset")
                if value_of(dut.o_irq):
                    self.note(f"edge {edge}: o_irq high during the management reset")
                if core and any(value_of(dut.o_hot_reset[p]) for p in range(self.h.num_ports)):
                    self.hot_during_mgmt += 1

    def finish(self):
        self.running = False
        self.h.errors.extend(self.violations)
        self.h.log.info("reset monitor: %d edges in core reset, %d edges checked around %d releases, "
                        "%d in management reset", self.core_cycles, self.edges_checked,
                        len(self.release_edges), self.mgmt_cycles)


async def read_counters(h):
    counters = {}
    for port in range(h.num_ports):
        for name in ("RX_TLPS", "TX_TLPS"):
            counters[(port, name)] = await h.reg_read(R.stats(port, name))
    return counters


async def start_two_vcs(h):
    """Map odd traffic classes to VC1, latch the map with a core reset and configure.

    Returns the credits advertised when the core first left reset.
    """
    await h.start(links=False)
    initial = await initial_advertisement(h)
    await h.reg_write(H.REG_TC_VC, TC_VC_ODD_ON_VC1)
    await h.core_reset()
    h.model.tc_vc = TC_VC_ODD_ON_VC1
    await h.start_links()
    h.attach_agents()
    await h.configure()
    return initial


async def busy(h, wanted=20, limit=600):
    """Wait until traffic flows and enough TLPs are inside the switch, so that a reset meets it."""
    for _ in range(0, limit, 2):
        if h.scoreboard.outstanding() >= wanted and sum(h.scoreboard.delivered.values()) >= wanted:
            return
        await h.cycles(2)


def backpressure(h):
    for controller in h.controllers:
        controller.ready_chance = h.rng.choice([1.0, 0.8, 0.5])
        controller.gap_chance = h.rng.choice([0.0, 0.1])
        controller.release_delay = h.rng.choice([2, 8, 30])


class TreeBeats:
    """Presents a one-beat TLP on some ports at every edge from e to e + RST_TREE_CYCLES.

    The core must ignore them all, so nothing is expected of them, and a completion or a count
    that one of them causes is reported by the scoreboard or the statistics check.
    """

    def __init__(self, h, tlps):
        self.h = h
        self.tlps = tlps
        self.driven = 0
        h.cycle_hooks.append(self.drive)

    def drive(self, cycle):
        h = self.h
        if h.ready_cycle == H.NEVER or not h.ready_cycle - H.RST_TREE_CYCLES - 1 <= cycle < h.ready_cycle:
            return
        step = cycle - (h.ready_cycle - H.RST_TREE_CYCLES - 1)
        for port, make in self.tlps.items():
            raw = make(step)
            controller = h.controllers[port]
            data, = to_segments(raw)
            controller.rx_data.value = data
            controller.rx_sop.value = 1
            controller.rx_eop.value = 1
            controller.rx_eop_dw.value = len(raw) // 4 - 1
            controller.rx_valid.value = 1
            controller.driven_valid = 1
            self.driven += 1
        if cycle == h.ready_cycle - 1:
            h.cycle_hooks.remove(self.drive)


@cocotb.test()
async def test_core_reset_alone(dut):
    """Core reset under traffic: settings kept, hot reset, credits and TLPs in the first cycle after (DR-8)."""
    h = Harness(dut)
    initial = await start_two_vcs(h)
    for name, value in KEPT.items():
        await h.reg_write(R.reg(name), value)
    backpressure(h)
    generator = TrafficGenerator(h, vcs=(0, 1), ro_chance=0.2, ido_chance=0.2, read_chance=0.2)
    generator.burst(40 * h.num_ports)
    await busy(h)
    delivered = sum(h.scoreboard.delivered.values())
    inside = h.scoreboard.outstanding()
    h.log.info("%d TLPs delivered before the core reset, %d outstanding", delivered, inside)
    h.check(inside > 0, "no TLP in flight when the core reset began")
    monitor = ResetMonitor(h, initial)

    # A configuration write and a read of it arrive upstream in the first cycle after the reset
    # tree releases
    up = h.model.upstream
    bus_value = 0x00FF0000 | H.INTERNAL_BUS << 8 | H.UPSTREAM_BUS
    write = T.cfg_request(True, False, H.UPSTREAM_BUS << 8, 0x18, H.HOST_RID, tag=0x33, data=bus_value)
    read = T.cfg_request(False, False, H.UPSTREAM_BUS << 8, 0x18, H.HOST_RID, tag=0x34)
    answers = {}
    for tag in (0x33, 0x34):
        answers[tag] = Event()

    counts = {}

    async def during_reset():
        # A beat presented while the core is in reset must be ignored
        await h.cycles(2)
        counts["start"] = await read_counters(h)
        ignored = T.cfg_request(False, False, H.UPSTREAM_BUS << 8, 0x00, H.HOST_RID, tag=0x35)
        controller = h.controllers[up]
        data, = to_segments(ignored)
        controller.rx_data.value = data
        controller.rx_sop.value = 1
        controller.rx_eop.value = 1
        controller.rx_eop_dw.value = len(ignored) // 4 - 1
        controller.rx_valid.value = 1
        await RisingEdge(h.dut.i_clk)
        controller.rx_valid.value = 0
        controller.rx_sop.value = 0
        controller.rx_eop.value = 0
        await h.cycles(4)
        counts["end"] = await read_counters(h)

    await h.core_reset(cycles=6, first_tlp=[write, read], during=during_reset)
    for tag in (0x33, 0x34):
        h.waiting[(up, H.HOST_RID, tag)] = [answers[tag], None]
    h.log.info("core released at cycle %d after %d cycles in reset", h.reset_release_cycle, monitor.core_cycles)

    # Nothing was counted while in reset
    changed = {key: (counts["start"][key], counts["end"][key]) for key in counts["start"]
               if counts["start"][key] != counts["end"][key]}
    h.check(not changed, f"statistics changed while the core was in reset: {changed}")

    # Credits carry the initial advertisement in the first cycle after the tree releases
    h.check(monitor.first_after_core is not None, "no cycle seen after the core reset")
    h.log.info("initial credits checked on %d ports in the first cycle after the tree released", h.num_ports)

    # The two TLPs of the first cycle are answered, the read with what the write put there
    for _ in range(400):
        await h.cycles(4)
        if all(answers[tag].is_set() for tag in answers):
            break
    for tag in (0x33, 0x34):
        h.check(answers[tag].is_set(), f"no completion for tag {tag:#x} sent in the first cycle after reset")
    result = h.waiting.pop((up, H.HOST_RID, 0x34), [None, None])[1]
    h.waiting.pop((up, H.HOST_RID, 0x33), None)
    if result is not None:
        value, = struct.unpack_from("<L", result, 12)
        h.check(value & 0xFFFFFF == bus_value & 0xFFFFFF,
                f"bus numbers read back as {value:#x} after the first-cycle write of {bus_value:#x}")
    h.log.info("TLPs of the first cycle after release accepted and answered")

    # Management settings survive, and the latched map is still in use
    for name, value in KEPT.items():
        seen = await h.reg_read(R.reg(name))
        h.check(seen == value, f"{name} reads {seen:#x} after the core reset, expected {value:#x}")
    active = await h.reg_read(H.REG_TC_VC_ACTIVE)
    h.check(active == TC_VC_ODD_ON_VC1, f"TC_VC_ACTIVE reads {active:#x} after the core reset")
    monitor.finish()

    # Links restart, the bridges are configured again, and both VCs carry traffic
    await h.start_links(h.model.downstream_ports())
    await h.wait_idle()
    await h.configure()
    generator.burst(300)
    await h.wait_idle(limit=100000)
    h.log.info("after the core reset: %d TLPs delivered in all, %d lost inside the core at the reset",
               sum(h.scoreboard.delivered.values()), h.scoreboard.lost_in_reset)
    h.finish()


async def apb_first_cycle(h, write, offset, value=0):
    """Start an APB transfer in the cycle in which the management reset is released."""
    dut = h.dut
    dut.i_mgmt_rst_n.value = 1
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = int(write)
    dut.i_paddr.value = offset
    dut.i_pwdata.value = value
    dut.i_pstrb.value = 0xF
    await RisingEdge(dut.i_clk)
    dut.i_penable.value = 1
    for wait in range(8):
        await ReadOnly()
        ready = value_of(dut.o_pready)
        data = value_of(dut.o_prdata)
        error = value_of(dut.o_pslverr)
        await RisingEdge(dut.i_clk)
        if ready:
            break
    else:
        h.fail("APB transfer started in the first cycle after the management reset never completed")
        ready = 0
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    h.check(not error, f"APB transfer at {offset:#x} after the management reset answered with an error")
    return data, wait


@cocotb.test()
async def test_mgmt_reset_alone(dut):
    """Management reset under traffic: the core runs on, the bus waits, and the first access after completes."""
    h = Harness(dut)
    await start_two_vcs(h)
    backpressure(h)

    # Settings that the reset returns to their defaults while TLPs flow
    await h.reg_write(R.reg("NOTICE_VENDOR_ID"), 0x1AB4)
    await h.reg_write(H.REG_VC_POLICY, 0x3)
    await h.reg_write(R.reg("PROF_WINDOW"), 256)
    await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~1)
    await h.reg_write(H.REG_EVENT_ENABLE, R.reg("EVENT_ERROR_LOGGED_MASK"))

    # An error makes o_irq high before the reset
    port = h.downstream(0)
    h.controllers[port].send(T.mem_write(h.window(port) + 0x40, bytes(16), h.port_id(port), tag=9))
    await h.cycles(60)
    h.check(value_of(dut.o_irq) == 1, "o_irq not high after a logged error with ERROR_LOGGED enabled")

    generator = TrafficGenerator(h, vcs=(0, 1), ro_chance=0.2, ido_chance=0.2, read_chance=0.2)
    generator.burst(40 * h.num_ports)
    await busy(h)
    monitor = ResetMonitor(h)

    # A read that starts before the reset waits through it and completes after
    read = cocotb.start_soon(h.reg_read(H.REG_ID))
    await RisingEdge(dut.i_clk)
    dut.i_mgmt_rst_n.value = 0
    inside = h.scoreboard.outstanding()
    h.log.info("management reset asserted at cycle %d during a register read, %d TLPs in flight", h.cycle, inside)
    h.check(inside > 0, "no TLP in flight when the management reset began")
    before = sum(h.scoreboard.delivered.values())
    await h.cycles(12)
    delivered_in_reset = [sum(h.scoreboard.delivered.values()) - before]
    h.log.info("%d TLPs left the switch during the management reset", delivered_in_reset[0])
    dut.i_mgmt_rst_n.value = 1
    value = await read
    h.check(value == R.reg("ID_VALUE"), f"read held through the management reset returned {value:#x}")
    h.log.info("read held through the reset completed with %#x", value)

    # A second reset, with a write in the first cycle after release, then reads
    await h.cycles(30)
    dut.i_mgmt_rst_n.value = 0
    await h.cycles(10)
    _, waits = await apb_first_cycle(h, True, R.reg("NOTICE_VENDOR_ID"), 0x5A5A)
    h.log.info("write in the first cycle after release completed with %d wait states", waits)
    h.check(waits == 1, f"write after the management reset took {waits} wait states, expected 1")
    data, _ = await apb_first_cycle(h, False, R.reg("NOTICE_VENDOR_ID"))
    h.check(data == 0x5A5A, f"NOTICE_VENDOR_ID reads {data:#x} after the first-cycle write, expected 0x5a5a")
    monitor.finish()
    h.check(monitor.mgmt_cycles >= 20, f"management reset seen for {monitor.mgmt_cycles} cycles only")
    h.check(monitor.hot_during_mgmt == 0,
            f"o_hot_reset high in {monitor.hot_during_mgmt} cycles of the management reset")
    h.check(delivered_in_reset[0] > 0, "no TLP left the switch while the management reset was asserted")

    # Defaults return, the latched map stays, and the log is empty
    expected = {"VC_POLICY": 0, "PROF_WINDOW": 0x800, "PLANE_ENABLE": h.all_planes, "EVENT_ENABLE": 0,
                "EVENT_STATUS": 0, "ERRLOG_COUNT": 0, "TC_VC": 0, "TC_VC_ACTIVE": TC_VC_ODD_ON_VC1}
    for name, value in expected.items():
        seen = await h.reg_read(R.reg(name))
        h.check(seen == value, f"{name} reads {seen:#x} after the management reset, expected {value:#x}")
    h.check(value_of(dut.o_irq) == 0, "o_irq high after the management reset")

    # The core kept forwarding throughout
    generator.burst(200)
    await h.wait_idle(limit=100000)
    states = await h.reg_read(H.REG_PLANE_STATE)
    h.check(states == 0, f"PLANE_STATE reads {states:#x} after the enables returned to their default")
    h.log.info("management resets under traffic: %d TLPs delivered, none lost",
               sum(h.scoreboard.delivered.values()))
    h.finish()


async def start_roles(h, roles):
    """Program port roles, latch them with a core reset and bring the links up.

    Returns the credits advertised when the core first left reset.
    """
    await h.start(links=False)
    initial = await initial_advertisement(h)
    value = 0
    for port, role in roles.items():
        value |= role << (2 * port)
    await h.reg_write(H.REG_ROLE, value)
    await h.core_reset()
    h.model.roles = [roles.get(p, ROLE_DOWN) for p in range(h.num_ports)]
    active = await h.reg_read(R.reg("ROLE_ACTIVE"))
    h.check(active == value, f"ROLE_ACTIVE reads {active:#x} after the core reset, expected {value:#x}")
    await h.start_links()
    h.attach_agents()
    await h.configure()
    return initial


@cocotb.test()
async def test_release_every_role(dut):
    """A TLP on an upstream, a downstream and an inter-switch port at edge e+5 of a core reset, edge by edge."""
    h = Harness(dut)
    up = h.model.upstream
    down, isw = h.pick_ports(0, 1)
    roles = {up: ROLE_UP, down: ROLE_DOWN, isw: ROLE_ISW}
    initial = await start_roles(h, roles)
    h.log.info("roles: port %d upstream, port %d downstream, port %d inter-switch", up, down, isw)

    # Traffic in flight, so that the reset meets it
    generator = TrafficGenerator(h, read_chance=0.2)
    generator.burst(20 * h.num_ports)
    await busy(h)
    monitor = ResetMonitor(h, initial, tree_edges=True)

    # Each of the three ports keeps its link through the reset and sends one request at e+5.
    # The bridges are reset, so the memory reads of the other two receive UR.
    bus_value = 0x00FF0000 | H.INTERNAL_BUS << 8 | H.UPSTREAM_BUS
    first = {
        up: [T.cfg_request(True, False, H.UPSTREAM_BUS << 8, 0x18, H.HOST_RID, tag=0x21, data=bus_value)],
        down: [T.mem_read(h.address_of(up, 0x40), 4, h.port_id(down), tag=0x22)],
        isw: [T.mem_read(h.address_of(up, 0x80), 4, h.port_id(isw), tag=0x23)],
    }
    ignored = {
        up: lambda step: T.cfg_request(False, False, H.UPSTREAM_BUS << 8, 0x00, H.HOST_RID, tag=0x50 + step),
        down: lambda step: T.mem_read(h.address_of(up, 0x100), 4, h.port_id(down), tag=0x58 + step),
        isw: lambda step: T.mem_read(h.address_of(up, 0x200), 4, h.port_id(isw), tag=0x60 + step),
    }
    counts = {}

    async def during_reset():
        await h.cycles(2)
        counts["start"] = await read_counters(h)

    # Assert the reset while a transmit port is in the middle of a TLP
    for port in h.model.downstream_ports():
        for i in range(4):
            h.write(up, port, 0x100 * i, 256, tag=0x70 + i)
    for _ in range(2000):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if any(value_of(dut.o_tx_valid[p]) and value_of(dut.o_tx_sop[p]) and not value_of(dut.o_tx_eop[p])
               for p in range(h.num_ports)):
            break
    h.log.info("core reset asserted at cycle %d with a TLP leaving in the middle of its beats", h.cycle)
    tree = TreeBeats(h, ignored)
    await h.core_reset(cycles=6, during=during_reset, keep_links=(down, isw), first_tlps=first)
    h.log.info("core released at cycle %d, first TLPs driven at cycle %d", h.reset_release_cycle, h.ready_cycle)
    await h.wait_idle(limit=4000)
    await h.cycles(8)
    counts["end"] = await read_counters(h)

    # Only the TLPs of edge e+5 were taken and counted
    for port in (up, down, isw):
        taken = counts["end"][(port, "RX_TLPS")] - counts["start"][(port, "RX_TLPS")]
        h.check(taken == len(first[port]),
                f"port {port}: RX_TLPS grew by {taken} over the reset, expected {len(first[port])} "
                f"(the TLPs of edge e+5 and none of edges e to e+{H.RST_TREE_CYCLES})")
    h.check(tree.driven == 3 * (H.RST_TREE_CYCLES + 1), f"{tree.driven} beats presented during the reset tree")
    h.check(monitor.first_after_core is not None, "no edge e+5 seen")
    monitor.finish()
    h.log.info("edge e+5: a configuration write upstream and reads on the downstream and inter-switch ports answered")

    # The other links restart, and the switch carries traffic again
    await h.start_links([p for p in h.model.downstream_ports() if p not in (down, isw)])
    await h.configure()
    generator.burst(10 * h.num_ports)
    await h.wait_idle(limit=100000)
    h.finish()


def peer_traffic(h, peer, count, tag_base):
    """Writes and reads between the inter-switch peer and the other ports, both ways."""
    up = h.model.upstream
    others = [p for p in range(h.num_ports) if p != peer]
    for i in range(count):
        other = others[i % len(others)]
        length = (4, 64, 256)[i % 3]
        tag = (tag_base + i) % 256
        h.write(peer, other, 0x1000 + 0x100 * (i % 64), length, tag=tag)
        if i % 4 == 0:
            h.read(peer, other, 0x8000 + 0x40 * (i % 64), 16, tag=(tag + 128) % 256)
        h.write(other, peer, 0x2000 + 0x100 * (i % 64), length, tag=tag)
        if i % 5 == 0 and other == up:
            h.read(up, peer, 0x9000 + 0x40 * (i % 64), 32, tag=tag)


@cocotb.test()
async def test_core_reset_inter_switch_peer(dut):
    """A core reset with an inter-switch port under traffic: the peer restarts flow control on o_hot_reset (DR-23)."""
    h = Harness(dut)
    up = h.model.upstream
    peer = h.downstream(1)
    initial = await start_roles(h, {up: ROLE_UP, peer: ROLE_ISW})
    controller = h.controllers[peer]
    controller.follow_hot_reset = True
    backpressure(h)
    h.log.info("port %d is inter-switch, its peer follows o_hot_reset", peer)

    # Both directions busy, with the peer holding a backlog behind its credits
    peer_traffic(h, peer, 40 * h.num_ports, 0)
    await busy(h, wanted=40)
    h.check(len(controller.queue) > 0, "the peer had no backlog when the core reset began")
    sent_before = controller.sent_tlps

    # The transmit beats at the first edge in reset are left to test_release_every_role, which
    # places a TLP there on purpose
    monitor = ResetMonitor(h, initial, first_edge=False)
    drops = await h.reg_read(R.stats(peer, "RX_DROPS"))

    # The peer keeps every TLP it has not finished sending while its link is down, and holds
    # its backlog until the bridges are configured again, so that the model routes it
    async def hold_backlog():
        controller.paused = True

    await h.core_reset(cycles=10, during=hold_backlog)
    h.check(controller.hot_reset_count == 1,
            f"the peer saw {controller.hot_reset_count} hot resets during one core reset")
    backlog = len(controller.queue)
    h.log.info("peer sent %d TLPs before the reset and keeps %d; %d lost inside the core, %d ignored in reset",
               sent_before, backlog, h.scoreboard.lost_in_reset, h.scoreboard.ignored_in_reset)

    await h.start_links([p for p in h.model.downstream_ports() if p != peer])
    for _ in range(200):
        if controller.link_up:
            break
        await h.cycles(4)
    h.check(controller.link_up, "the peer's link did not restart after the core reset")
    monitor.finish()
    await h.configure()
    controller.paused = False
    h.log.info("peer link up again with InitFC %s, sending its backlog of %d",
               {t: controller.limits[t][0] for t in TYPES}, backlog)
    peer_traffic(h, peer, 20 * h.num_ports, 64)
    await h.wait_idle(limit=100000)

    # Nothing the peer sent after the restart was dropped as an overflow or lost
    after = await h.reg_read(R.stats(peer, "RX_DROPS"))
    h.check(after == drops, f"port {peer}: RX_DROPS went from {drops} to {after}, the peer overran its credits")
    count = await h.reg_read(H.REG_ERRLOG_COUNT)
    h.check(count == 0, f"error log holds {count} entries after the inter-switch reset")
    h.log.info("inter-switch reset: %d TLPs delivered, %d lost inside the core, %d ignored in reset",
               sum(h.scoreboard.delivered.values()), h.scoreboard.lost_in_reset, h.scoreboard.ignored_in_reset)
    h.finish()
