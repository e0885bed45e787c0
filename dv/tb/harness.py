# Top-level testbench harness

import logging
import os
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, ReadOnly, Event
from cocotbext.apb import ApbBus, ApbMaster

from model import tlp as T
from model.routing import SwitchModel
from model.scoreboard import Scoreboard
from tb.controller import PortController, value_of
from tb import regs as R

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 6000

# Cycles by which the core leaves reset after i_rst_n is first sampled high (interface
# specification, Resets)
RST_TREE_CYCLES = 4
NEVER = 1 << 62
HOST_RID = 0x0000
UPSTREAM_BUS = 1
INTERNAL_BUS = 2
MEM_WINDOW_BASE = 0x4000_0000
MEM_WINDOW_SIZE = 0x0100_0000
HOST_MEMORY = 0x8000_0000

# Register offsets, by their names in the register header
REG_ID = R.reg("ID")
REG_CONFIG = R.reg("CONFIG")
REG_ROLE = R.reg("ROLE")
REG_UPSTREAM = R.reg("UPSTREAM")
REG_TC_VC = R.reg("TC_VC")
REG_TC_VC_ACTIVE = R.reg("TC_VC_ACTIVE")
REG_PLANE_ENABLE = R.reg("PLANE_ENABLE")
REG_PLANE_STATE = R.reg("PLANE_STATE")
REG_VC_POLICY = R.reg("VC_POLICY")
REG_EVENT_STATUS = R.reg("EVENT_STATUS")
REG_EVENT_ENABLE = R.reg("EVENT_ENABLE")
REG_ERRLOG_COUNT = R.reg("ERRLOG_COUNT")
REG_ERRLOG_CTRL = R.reg("ERRLOG_CTRL")
REG_ERRLOG_INFO = R.reg("ERRLOG_INFO")
REG_ERRLOG_HDR3 = R.reg("ERRLOG_HDR", 3)
REG_STATS = R.reg("STATS", 0)
FULL_PORTS = 16

# Cover points that only the testbench sees, in the bit order of python_hit in dv/tb/tb_cover.sv
PYTHON_POINTS = tuple(f"ingress_{t}_vc{vc}_exhausted" for vc in range(2)
                      for t in ("ph", "pd", "nph", "npd", "cplh", "cpld")) + \
    tuple(f"egress_{t}_held" for t in ("ph", "pd", "nph", "npd", "cplh", "cpld")) + \
    ("ro_overtakes", "ido_overtakes", "core_reset_tlps_inside", "mgmt_reset_tlps_inside")


class TestFailure(AssertionError):
    pass


def parameter(dut, name, default):
    """A parameter of the testbench top, passed through to the switch."""
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return default


def full_size_only(test):
    """Keep a test that addresses sixteen ports only when the switch has them."""
    import cocotb
    ports = FULL_PORTS
    try:
        ports = len(cocotb.top.i_rx_valid)
    except AttributeError:
        pass
    if ports >= FULL_PORTS:
        return test
    name = getattr(test, "name", None) or getattr(getattr(test, "func", None), "__name__", "a test")
    logging.getLogger("cocotb.tb").info("%s needs %d ports and runs at full size only", name, FULL_PORTS)
    return None


class Harness:
    """Clock, resets, port controllers, reference model and checkers around the switch."""

    def __init__(self, dut, num_ports=None, tc_vc=0):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.num_ports = num_ports or len(dut.i_rx_valid)
        self.num_planes = parameter(dut, "NUM_PLANES", 4)
        self.model = SwitchModel(self.num_ports, tc_vc=tc_vc)
        self.errors = []
        self.controllers = [PortController(self, p) for p in range(self.num_ports)]
        self.scoreboard = Scoreboard(self.model, self.log,
                                     withheld=lambda p, vc, cls: self.controllers[p].withheld[vc][cls])
        self.scoreboard.errors = self.errors
        self.cycle = 0
        self.reset_release_cycle = 0
        self.reset_from = 0
        self.ready_cycle = NEVER
        self.pending_assert = False
        self.pending_clear = False
        self.kept_links = ()
        self.watchdog_limit = WATCHDOG_CYCLES
        self.watchdog_paused = False
        self.tags = [0] * self.num_ports
        self.waiting = {}
        self.responders = set()
        self.port_ids = {}
        self.cycle_hooks = []
        self.apb = None
        self._loop = None
        self.pending_release = False
        self.watchdog_tripped = False
        self.cover_pending = 0
        self.cover_driven = 0
        self.mgmt_level = 0
        self.cover_handle = None
        try:
            self.cover_handle = dut.u_switch.u_cover.python_hit
        except AttributeError:
            self.log.warning("no cover point module bound into the switch, testbench cover points not counted")
        self.scoreboard.cover = self.cover

    # Failures
    def fail(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error("%s", text)

    def check(self, condition, text):
        if not condition:
            self.fail(text)

    # Cover points
    def cover(self, name):
        self.cover_pending |= 1 << PYTHON_POINTS.index(name)

    def _drive_cover(self):
        if self.cover_handle is not None and self.cover_pending != self.cover_driven:
            self.cover_handle.value = self.cover_pending
            self.cover_driven = self.cover_pending
        self.cover_pending = 0

    # Start-up
    async def start(self, links=True):
        dut = self.dut
        if self.cover_handle is not None:
            self.cover_handle.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_mgmt_rst_n.value = 0
        for controller in self.controllers:
            controller.drive_idle()
        bus = ApbBus(dut, None,
                     signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                              "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
                     optional_signals={"penable": "i_penable", "pstrb": "i_pstrb", "pslverr": "o_pslverr"})
        self.apb = ApbMaster(bus, dut.i_clk)
        self.apb.return_int = True
        logging.getLogger("cocotb.apb").setLevel(logging.WARNING)
        for _ in range(8):
            await RisingEdge(dut.i_clk)
        dut.i_mgmt_rst_n.value = 1
        dut.i_rst_n.value = 1
        self.reset_release_cycle = 0
        self.ready_cycle = RST_TREE_CYCLES + 1
        self._loop = cocotb.start_soon(self._run())
        await RisingEdge(dut.i_clk)
        if links:
            await self.start_links()

    async def start_links(self, ports=None):
        ports = range(self.num_ports) if ports is None else ports
        for port in ports:
            cocotb.start_soon(self.controllers[port].start_link())
        for _ in range(200):
            await RisingEdge(self.dut.i_clk)
            if all(self.controllers[p].link_up for p in ports):
                break
        missing = [p for p in ports if not self.controllers[p].link_up]
        if missing:
            raise TestFailure(f"links did not come up on ports {missing} (o_fc_hold or reset stuck)")
        self.log.info("links up on %d ports", len(list(ports)))

    # Main loop, one pass per cycle
    async def _run(self):
        clk = self.dut.i_clk
        last_outstanding_cycle = 0
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            cycle = self.cycle
            if self.pending_clear and not self.pending_assert:
                self._clear_for_reset(cycle)
            if self.pending_assert:
                self._assert_core(cycle)
            if self.pending_release:
                self._release_core(cycle)
            if cycle == self.ready_cycle:
                self._core_ready(cycle)
            for controller in self.controllers:
                controller.drive(cycle)
            for hook in list(self.cycle_hooks):
                hook(cycle)
            self._drive_cover()
            await ReadOnly()
            for controller in self.controllers:
                controller.sample(cycle)

            # Count a management reset however the test drives it
            mgmt = value_of(self.dut.i_mgmt_rst_n)
            if self.mgmt_level and not mgmt:
                self._cover_reset("mgmt_reset_tlps_inside")
            self.mgmt_level = mgmt

            # Watchdog over outstanding work, every 64 cycles to keep the loop fast
            if cycle % 64:
                continue
            if self.watchdog_paused or self.scoreboard.outstanding() == 0:
                last_outstanding_cycle = cycle
            elif cycle - max(self.scoreboard.last_progress, last_outstanding_cycle) > self.watchdog_limit:
                self.fail(f"watchdog: no TLP left the switch for {self.watchdog_limit} cycles "
                          f"with {self.scoreboard.outstanding()} outstanding")
                for text in self.scoreboard.missing()[:10]:
                    self.log.error("  waiting: %s", text)
                last_outstanding_cycle = cycle
                self.scoreboard.last_progress = cycle
                self.watchdog_tripped = True

    async def cycles(self, count):
        if count > 0:
            await ClockCycles(self.dut.i_clk, count)

    async def wait_idle(self, limit=50000, quiet=16):
        """Wait until every queue is empty and every expected TLP has left."""
        calm = 0
        for _ in range(0, limit, 4):
            await self.cycles(4)
            busy = any(not c.idle for c in self.controllers) or self.scoreboard.outstanding()
            calm = 0 if busy else calm + 4
            if calm >= quiet:
                return True
            if self.watchdog_tripped:
                self.watchdog_tripped = False
                return False
        self.fail(f"traffic did not drain within {limit} cycles")
        return False

    def finish(self):
        self.scoreboard.check_end()
        for controller in self.controllers:
            self.errors.extend(controller.reassembler.errors)
        self.log.info("routes %s, generated by the switch %d, lost inside the core at a reset %d, "
                      "ignored by the core in reset %d", dict(self.scoreboard.routes),
                      len(self.scoreboard.generated), self.scoreboard.lost_in_reset,
                      self.scoreboard.ignored_in_reset)
        waited, allowed, text = self.scoreboard.worst_exit
        self.log.info("exit bound %d cycles: closest %d of %d allowed, %s", self.scoreboard.exit_bound,
                      waited, allowed, text() if text else "no TLP left")
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # Resets
    def core_ignores(self, cycle):
        """True when a beat driven in this cycle reaches the core while it is in reset."""
        return self.reset_from <= cycle < self.ready_cycle

    def core_running(self, cycle):
        """True once the outputs seen in this cycle's read-only phase come from a running core."""
        return cycle >= self.ready_cycle

    async def core_reset(self, cycles=8, first_tlp=None, during=None, keep_links=(), first_tlps=None):
        """Reset the core alone, and optionally send TLPs in the first cycle after it leaves reset.

        The upstream link and the links of keep_links stay up and restart their credit state with
        the core. Their controllers send first_tlps (a dict of port and TLPs, first_tlp for the
        upstream port) in the first cycle in which the core takes a beat, RST_TREE_CYCLES after
        i_rst_n is first sampled high. Controllers that follow o_hot_reset are left to it. during
        is a coroutine function awaited while the core is in reset, before the remaining cycles.
        """
        self.log.info("core reset for %d cycles", cycles)
        self._cover_reset("core_reset_tlps_inside")
        up = self.model.upstream
        kept = {up, *keep_links}
        self.kept_links = tuple(kept)
        self.pending_assert = True
        self.pending_clear = True
        while self.pending_clear:
            await RisingEdge(self.dut.i_clk)
        if during is not None:
            await during()
        await self.cycles(cycles)

        # Kept links restart their credit state with the core
        first_tlps = dict(first_tlps or {})
        if first_tlp is not None:
            first_tlps[up] = first_tlp
        for port in kept:
            controller = self.controllers[port]
            for t in controller.limits:
                controller.limits[t] = [0, 0]
                controller.consumed[t] = [0, 0]
            raws = first_tlps.get(port, [])
            for raw in raws if isinstance(raws, list) else [raws]:
                controller.send(raw, ignore_credits=True)
        self.pending_release = True
        while self.cycle < self.ready_cycle:
            await RisingEdge(self.dut.i_clk)

    def _cover_reset(self, name):
        inside = self.scoreboard.outstanding()
        if inside > (500 if self.num_ports >= FULL_PORTS else 100):
            self.log.info("reset with %d TLPs inside the switch", inside)
            self.cover(name)

    def _assert_core(self, cycle):
        self.pending_assert = False
        self.dut.i_rst_n.value = 0
        self.reset_from = cycle
        self.ready_cycle = NEVER

    def _clear_for_reset(self, cycle):
        """Forget what the core held, once the beats that left before the reset have been taken.

        This runs in the cycle after i_rst_n is driven low, so a beat that the switch still
        presents at the first edge in reset counts as delivered here, and only the reset
        monitors report it.
        """
        self.pending_clear = False
        for controller in self.controllers:
            if controller.follow_hot_reset:
                continue
            controller.queue.clear()
            controller.current = None
            controller.link_up = False
            controller.blocked = None
            controller.reassembler.reset()
            for releases in controller.releases:
                releases.clear()
            if controller.port not in self.kept_links:
                controller.link_up_in.value = 0
                self.model.link_up[controller.port] = False
        self.scoreboard.core_reset()
        self.waiting.clear()

    def _release_core(self, cycle):
        self.pending_release = False
        self.dut.i_rst_n.value = 1
        self.reset_release_cycle = cycle
        self.ready_cycle = cycle + RST_TREE_CYCLES + 1
        for port in self.kept_links:
            self.controllers[port].write_partner_limits(reset=True)

    def _core_ready(self, cycle):
        """Let the kept links send from the first cycle in which the core takes a beat."""
        for port in self.kept_links:
            controller = self.controllers[port]
            controller.link_up = True
            controller.resample = 3
            self.model.link_up[port] = True
        self.kept_links = ()

    async def mgmt_reset(self, cycles=8):
        self.log.info("management reset for %d cycles", cycles)
        self.dut.i_mgmt_rst_n.value = 0
        await self.cycles(cycles)
        self.dut.i_mgmt_rst_n.value = 1

    # Register access
    async def reg_read(self, offset):
        return await self.apb.read(offset)

    async def reg_write(self, offset, value, strb=-1):
        await self.apb.write(offset, value, strb=strb)

    # Identities of the devices behind each port
    def secondary_bus(self, port):
        return 0x10 + port

    def port_id(self, port):
        if port == self.model.upstream:
            return HOST_RID
        return self.secondary_bus(port) << 8

    def window(self, port):
        return MEM_WINDOW_BASE + port * MEM_WINDOW_SIZE

    def pref_window(self, port):
        return (port + 1) << 36

    def pick_ports(self, *indices):
        """Distinct downstream ports, the index-th where it is still free, else the next free one."""
        ports = self.model.downstream_ports()
        chosen = []
        for index in indices:
            position = index % len(ports)
            while ports[position] in chosen:
                position = (position + 1) % len(ports)
            chosen.append(ports[position])
        return chosen

    def downstream(self, index):
        """The index-th downstream port, counted from the end when negative."""
        ports = self.model.downstream_ports()
        return ports[index % len(ports)]

    @property
    def all_planes(self):
        return (1 << self.num_planes) - 1

    def address_of(self, port, offset=0):
        """An address that routes to the given port."""
        if port == self.model.upstream:
            return HOST_MEMORY + offset
        return self.window(port) + offset

    # Requests from the harness's own agents
    def next_tag(self, port):
        tag = self.tags[port]
        self.tags[port] = (tag + 1) % 256
        return tag

    async def nonposted(self, port, raw, timeout=4000):
        """Send a request and wait for its completion, returned as bytes."""
        h = T.parse(raw)
        done = Event()
        key = (port, h.rid, h.tag)
        self.waiting[key] = [done, None]
        self.controllers[port].send(raw)
        for _ in range(timeout):
            await RisingEdge(self.dut.i_clk)
            if done.is_set():
                break
        result = self.waiting.pop(key, [None, None])[1]
        if result is None:
            self.fail(f"port {port}: no completion for {T.describe(raw)} in {timeout} cycles")
        return result

    def _completion_seen(self, port, raw, cycle):
        h = T.parse(raw)
        if h.kind == "cpl":
            key = (port, h.target_id, h.tag)
            if key in self.waiting:
                self.waiting[key][1] = raw
                self.waiting[key][0].set()
        elif h.kind == "mem" and h.cls == T.CLS_NP and port in self.responders:
            self._respond(port, h)
        elif h.kind == "cfg0" and port in self.responders:
            data = struct.pack("<L", 0xC0DE0000 | h.address) if not h.has_data else b""
            self.controllers[port].send(T.completion(h.rid, h.target_id, h.tag, data, byte_count=4))

    def _respond(self, port, h):
        length = max(h.length, 1) * 4
        data = bytes((h.address + i) & 0xFF for i in range(length))
        raw = T.completion(h.rid, self.port_id(port), h.tag, data, tc=h.tc, ro=h.ro, ido=h.ido)
        self.controllers[port].send(raw)

    def attach_agents(self, responders=True):
        for controller in self.controllers:
            controller.on_receive = (lambda raw, cycle, p=controller.port: self._completion_seen(p, raw, cycle))
            if responders:
                self.responders.add(controller.port)

    # Configuration through the upstream port
    async def cfg_read(self, target, register):
        up = self.model.upstream
        type1 = (target >> 8) != UPSTREAM_BUS
        raw = T.cfg_request(False, type1, target, register, HOST_RID, tag=self.next_tag(up))
        cpl = await self.nonposted(up, raw)
        if cpl is None or len(cpl) < 16:
            return None
        return struct.unpack_from("<L", cpl, 12)[0]

    async def cfg_write(self, target, register, value, first_be=0xF):
        up = self.model.upstream
        type1 = (target >> 8) != UPSTREAM_BUS
        raw = T.cfg_request(True, type1, target, register, HOST_RID, tag=self.next_tag(up),
                            data=value, first_be=first_be)
        return await self.nonposted(up, raw)

    async def find_pcie_cap(self, target):
        pointer = (await self.cfg_read(target, 0x34) or 0) & 0xFC
        for _ in range(16):
            if not pointer:
                return None
            header = await self.cfg_read(target, pointer) or 0
            if header & 0xFF == 0x10:
                return pointer
            pointer = (header >> 8) & 0xFC
        return None

    def cfg_write_nowait(self, target, register, value, first_be=0xF):
        up = self.model.upstream
        type1 = (target >> 8) != UPSTREAM_BUS
        raw = T.cfg_request(True, type1, target, register, HOST_RID, tag=self.next_tag(up),
                            data=value, first_be=first_be)
        self.controllers[up].send(raw)

    async def wait_local_completions(self, limit=20000):
        """Wait until the switch has answered every configuration request sent to it."""
        upstream = self.controllers[self.model.upstream]
        for _ in range(0, limit, 8):
            if upstream.idle and not any(value[0] == "cfg" for value in self.scoreboard.switch_cpl.values()):
                return
            await self.cycles(8)
        self.fail("configuration requests not completed")

    async def configure(self, mps=256):
        """Give every bridge its buses, windows, enables and payload size."""
        up = self.model.upstream
        upstream_id = UPSTREAM_BUS << 8
        last_bus = self.secondary_bus(self.num_ports - 1)
        top = self.window(self.num_ports) - 1
        mps_code = {128: 0, 256: 1}[mps]

        # Upstream bridge first, so that its secondary bus reaches the other bridges
        self.cfg_write_nowait(upstream_id, 0x18, last_bus << 16 | INTERNAL_BUS << 8 | UPSTREAM_BUS)
        self.cfg_write_nowait(upstream_id, 0x20, ((top >> 16) & 0xFFF0) << 16 | (MEM_WINDOW_BASE >> 16) & 0xFFF0)
        self.cfg_write_nowait(upstream_id, 0x24, 0xFFF1 << 16 | 0x0001)
        self.cfg_write_nowait(upstream_id, 0x28, self.pref_window(0) >> 32)
        self.cfg_write_nowait(upstream_id, 0x2C, (self.pref_window(self.num_ports) >> 32) - 1)
        self.cfg_write_nowait(upstream_id, 0x04, 0x0006)
        await self.wait_local_completions()

        # Every bridge is the same design, so one capability walk per kind serves all
        downstream = self.model.downstream_ports()
        first_id = INTERNAL_BUS << 8 | downstream[0] << 3
        caps = {}
        for name, target in (("up", upstream_id), ("down", first_id)):
            cap = await self.find_pcie_cap(target)
            if cap is None:
                self.fail(f"{name}stream bridge has no PCI Express capability")
                continue
            control = await self.cfg_read(target, cap + 8) or 0
            caps[name] = (cap, (control & ~0xE0 & 0xFFFF) | mps_code << 5)
        if "up" in caps:
            cap, control = caps["up"]
            self.model.bridges[up].pcie_cap = cap
            self.cfg_write_nowait(upstream_id, cap + 8, control)

        # Downstream bridges, pipelined
        for port in downstream:
            bridge_id = INTERNAL_BUS << 8 | port << 3
            bus = self.secondary_bus(port)
            base = self.window(port)
            limit = base + MEM_WINDOW_SIZE - 1
            pref = self.pref_window(port)
            self.cfg_write_nowait(bridge_id, 0x18, bus << 16 | bus << 8 | INTERNAL_BUS)
            self.cfg_write_nowait(bridge_id, 0x20, ((limit >> 16) & 0xFFF0) << 16 | (base >> 16) & 0xFFF0)
            self.cfg_write_nowait(bridge_id, 0x24, 0xFFF1 << 16 | 0x0001)
            self.cfg_write_nowait(bridge_id, 0x28, pref >> 32)
            self.cfg_write_nowait(bridge_id, 0x2C, pref >> 32)
            self.cfg_write_nowait(bridge_id, 0x04, 0x0006)
            if "down" in caps:
                cap, control = caps["down"]
                self.model.bridges[port].pcie_cap = cap
                self.cfg_write_nowait(bridge_id, cap + 8, control)
        await self.wait_local_completions()
        self.log.info("bridges configured: buses, windows, enables, MPS %d", mps)

    def backpressure(self, ready=(1.0, 0.8, 0.6), delays=(2, 8, 30), gaps=(0.0, 0.1)):
        """Give every link partner a random ready rate, credit return delay and idle-beat rate."""
        for controller in self.controllers:
            controller.ready_chance = self.rng.choice(ready)
            controller.release_delay = self.rng.choice(delays)
            controller.gap_chance = self.rng.choice(gaps)

    async def overflow(self, port, target, raw, fill_tag=0):
        """Fill the posted credits of a port behind a held target, then send raw past them.

        Returns the item sent; its expectation is withdrawn, because the switch drops it.
        """
        source = self.controllers[port]
        self.controllers[target].set_hold(("ph", "pd"), True)
        for i in range(200):
            self.write(port, target, 0x100 * i, 256, tag=(fill_tag + i) % 256)

        # Credits still flow while the queues behind the ingress fill, so wait for a steady stall
        steady = 0
        for _ in range(400):
            await self.cycles(10)
            steady = steady + 1 if source.blocked is not None else 0
            if steady >= 20:
                break
        if steady < 20:
            self.fail(f"posted credits of port {port} never stayed used up")
        queued = list(source.queue)
        source.queue.clear()
        item = source.send(raw, ignore_credits=True)
        await self.cycles(4)
        self.scoreboard.withdraw(item.entries)
        source.queue.extend(queued)
        return item

    # Traffic helpers
    def write(self, src, dst, offset, length, tag=0, tc=0, ro=False, ido=False, rid=None):
        rid = self.port_id(src) if rid is None else rid
        address = self.address_of(dst, offset)
        data = bytes((offset + tag + i) & 0xFF for i in range(length))
        raw = T.mem_write(address, data, rid, tag=tag, tc=tc, ro=ro, ido=ido)
        return self.controllers[src].send(raw)

    def read(self, src, dst, offset, length, tag=0, tc=0, ro=False, ido=False, rid=None):
        rid = self.port_id(src) if rid is None else rid
        raw = T.mem_read(self.address_of(dst, offset), length, rid, tag=tag, tc=tc, ro=ro, ido=ido)
        return self.controllers[src].send(raw)
