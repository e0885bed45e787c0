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

TC_VC_ODD_ON_VC1 = 0xAA

# Initial advertisement per VC and type, from the receive unit's credit budgets
INITIAL_CREDITS = ({"ph": 69, "pd": 192, "nph": 32, "npd": 16, "cplh": 50, "cpld": 128},
                   {"ph": 38, "pd": 64, "nph": 16, "npd": 8, "cplh": 29, "cpld": 32})

# Management settings that a core reset must leave alone
KEPT = {"NOTICE_VENDOR_ID": 0x1AB4, "CONG_THRESHOLD": 0x0C0, "NOTICE_INTERVAL": 0x0321,
        "VC_WEIGHT": 0x23, "TOLERANCE": 0x18, "EVENT_ENABLE": 0x20}


class ResetMonitor:
    """Samples the reset-related outputs in every cycle, after the design has settled."""

    def __init__(self, h):
        self.h = h
        self.core_cycles = 0
        self.mgmt_cycles = 0
        self.first_after_core = None
        self.was_core_reset = False
        self.running = True
        self.violations = []
        cocotb.start_soon(self._run())

    def note(self, text):
        if len(self.violations) < 20:
            self.h.log.error("%s", text)
        self.violations.append(text)

    async def _run(self):
        dut = self.h.dut
        up = self.h.model.upstream
        while self.running:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.h.cycle
            core = value_of(dut.i_rst_n)
            mgmt = value_of(dut.i_mgmt_rst_n)
            if not core:
                self.core_cycles += 1
                for port in range(self.h.num_ports):
                    hot = value_of(dut.o_hot_reset[port])
                    if hot != (port != up):
                        self.note(f"cycle {cycle}: o_hot_reset[{port}] is {hot} during the core reset")
                    if value_of(dut.o_tx_valid[port]):
                        self.note(f"cycle {cycle}: o_tx_valid[{port}] high during the core reset")
            elif self.was_core_reset:
                self.first_after_core = {
                    port: {t: [value_of(self.h.controllers[port].fc_out[t][vc]) for vc in range(2)]
                           for t in TYPES}
                    for port in range(self.h.num_ports)}
            if not mgmt:
                self.mgmt_cycles += 1
                if value_of(dut.o_pready):
                    self.note(f"cycle {cycle}: o_pready high during the management reset")
                if value_of(dut.o_irq):
                    self.note(f"cycle {cycle}: o_irq high during the management reset")
            self.was_core_reset = not core


async def read_counters(h):
    counters = {}
    for port in range(h.num_ports):
        for name in ("RX_TLPS", "TX_TLPS"):
            counters[(port, name)] = await h.reg_read(R.stats(port, name))
    return counters


async def start_two_vcs(h):
    """Map odd traffic classes to VC1, latch the map with a core reset and configure."""
    await h.start(links=False)
    await h.reg_write(H.REG_TC_VC, TC_VC_ODD_ON_VC1)
    await h.core_reset()
    h.model.tc_vc = TC_VC_ODD_ON_VC1
    await h.start_links()
    h.attach_agents()
    await h.configure()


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


@cocotb.test()
async def test_core_reset_alone(dut):
    """Core reset under traffic: settings kept, hot reset, credits and TLPs in the first cycle after (DR-8)."""
    h = Harness(dut)
    await start_two_vcs(h)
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
    monitor = ResetMonitor(h)

    # A configuration write and a read of it arrive upstream in the first cycle after release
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

    # Credits carry the initial advertisement in the first cycle after release
    h.check(monitor.first_after_core is not None, "no cycle seen after the core reset")
    for port, values in (monitor.first_after_core or {}).items():
        for t in TYPES:
            expected = [INITIAL_CREDITS[vc][t] for vc in range(2)]
            h.check(values[t] == expected,
                    f"port {port}: {t} credits {values[t]} in the first cycle after reset, expected {expected}")
    h.log.info("initial credits checked on %d ports in the first cycle after release", h.num_ports)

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
    monitor.running = False
    h.errors.extend(monitor.violations)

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
    await h.cycles(12)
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
    monitor.running = False
    h.errors.extend(monitor.violations)
    h.check(monitor.mgmt_cycles >= 20, f"management reset seen for {monitor.mgmt_cycles} cycles only")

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
