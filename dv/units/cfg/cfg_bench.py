"""Testbench and reference model of the virtual bridges."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# Port count of the harness, 16 unless the run sets NUM_PORTS for a smaller build
NUM_PORTS = int(os.environ.get("NUM_PORTS", "16"))
CELL_W = 256
BRIDGE_W = 157
CLS_P, CLS_NP, CLS_CPL = 0, 1, 2
ROLE_DOWN, ROLE_UP, ROLE_ISW = 0, 1, 2
ERR_MALFORMED, ERR_OVERFLOW, ERR_UR, ERR_UNEXP_CPL, ERR_POISONED = 1, 2, 3, 4, 5

# Config space dword indices
IDX_COMMAND, IDX_BUS, IDX_SEC_STATUS, IDX_MEM, IDX_PREF = 1, 6, 7, 8, 9
IDX_BRIDGE_CTL, IDX_DEV_CAP, IDX_DEV_CTL, IDX_LINK_CTL = 15, 17, 18, 20


def to_int(value):
    """Integer of a signal, with unknown bits as 0 (slots of idle ports hold no data)."""
    text = str(value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def swap32(value):
    return int.from_bytes(value.to_bytes(4, "little"), "big")


def cell_of(dwords):
    value = 0
    for n, dword in enumerate(dwords):
        value |= (dword & 0xFFFFFFFF) << (32 * n)
    return value


def dwords_of(cell, count=8):
    return [(cell >> (32 * n)) & 0xFFFFFFFF for n in range(count)]


def cfg_request(write, type1, rid, tag, bus, dev, fn, offset, be=0xF, data=0, tc=0, attr=0):
    """Configuration request as a cell, data given as the register value."""
    dw0 = ((0b010 if write else 0b000) << 29) | ((0b00101 if type1 else 0b00100) << 24)
    dw0 |= (tc << 20) | (attr << 12) | 1
    dw1 = (rid << 16) | (tag << 8) | be
    dw2 = (bus << 24) | (dev << 19) | (fn << 16) | (offset & 0xFFC)
    words = [dw0, dw1, dw2]
    if write:
        words.append(swap32(data))
    return cell_of(words)


def message(code, rid=0x0100, routing=0b100, data=None, dw2=0, dw3=0):
    fmt = 0b011 if data is not None else 0b001
    dw0 = (fmt << 29) | ((0b10000 | routing) << 24) | (1 if data is not None else 0)
    words = [dw0, (rid << 16) | code, dw2, dw3]
    if data is not None:
        words.append(data)
    return cell_of(words)


def mrd_byte_count(length, first_be, last_be):
    """Byte count of a memory read, from the base specification's byte enable rules."""
    if length == 1:
        if first_be == 0:
            return 1
        if first_be & 0b1001 == 0b1001:
            return 4
        if first_be & 0b1101 == 0b0101 or first_be & 0b1011 == 0b1010:
            return 3
        if first_be in (0b0011, 0b0110, 0b1100):
            return 2
        return 1
    total = (length if length else 1024) * 4
    for bit in range(4):
        if first_be >> bit & 1:
            break
        total -= 1
    for bit in (3, 2, 1, 0):
        if last_be >> bit & 1:
            break
        total -= 1
    return total


def completion_for(request, completer, status, data=None):
    """Expected completion dwords for a request cell."""
    dw0, dw1, dw2, dw3 = dwords_of(request, 4)
    fmt = dw0 >> 29
    tlp_type = (dw0 >> 24) & 0x1F
    byte_count, lower = 4, 0
    if tlp_type in (0, 1) and not fmt & 0b010:
        first_be, last_be = dw1 & 0xF, (dw1 >> 4) & 0xF
        byte_count = mrd_byte_count(dw0 & 0x3FF, first_be, last_be) & 0xFFF
        address = dw3 if fmt & 1 else dw2
        offset = 0
        for bit in range(4):
            if first_be >> bit & 1:
                offset = bit
                break
        lower = (address & 0x7C) | offset
    keep = dw0 & ((1 << 23) | (0x7 << 20) | (1 << 19) | (1 << 18) | (0x3 << 12))
    if data is None:
        out0 = (0b000 << 29) | (0b01010 << 24) | keep
    else:
        out0 = (0b010 << 29) | (0b01010 << 24) | keep | 1
    out1 = (completer << 16) | (status << 13) | byte_count
    out2 = (dw1 & 0xFFFF0000) | (dw1 & 0xFF00) | lower
    words = [out0, out1, out2]
    if data is not None:
        words.append(swap32(data))
    return words


class BridgeModel:
    """Configuration space of one bridge as the unit specification gives it."""

    def __init__(self, port, upstream):
        self.port = port
        self.upstream = upstream
        self.values = {}
        self.writable = {}
        self.clearable = {}
        self.link = (0, 0, 0)
        self.reset()

    def reset(self):
        up = self.upstream
        self.values = {
            0: 0x00010000, 1: 0x00100000, 2: 0x06040000, 3: 0x00010000, 9: 0x00010001,
            13: 0x40,
            16: 0x10 | (0x80 << 8) | (2 << 16) | ((5 if up else 6) << 20),
            17: 0x1 | (1 << 15),
            18: (1 << 4) | (1 << 11) | (2 << 12),
            19: 5 | (16 << 4) | ((0 if up else 1) << 20) | (1 << 22) | (self.port << 24),
            27: 0x3E, 28: 0x5, 32: 0x05 | (1 << 23),
        }
        self.writable = {
            1: 0x146, 3: 0xFF, 6: 0x00FFFFFF, 8: 0xFFF0FFF0, 9: 0xFFF0FFF0,
            10: 0xFFFFFFFF, 11: 0xFFFFFFFF, 15: 0x004300FF, 18: 0x78FF,
            20: 0xC0 if up else 0xD0, 28: 0xF, 32: 0x00710000, 33: 0xFFFFFFFC,
            34: 0xFFFFFFFF, 35: 0xFFFF,
        }
        self.clearable = {1: 0xC0000000, 7: 0xC0000000, 18: 0x000F0000}

    def read(self, index):
        value = self.values.get(index, 0)
        if index == IDX_LINK_CTL:
            up_link, speed, width = self.link
            value &= 0xFFFF
            value |= (speed << 16) | (width << 20)
            if up_link and not self.upstream:
                value |= 1 << 29
        return value

    def write(self, index, be, data):
        mask = sum(0xFF << (8 * b) for b in range(4) if be >> b & 1)
        writable = self.writable.get(index, 0) & mask
        clear = self.clearable.get(index, 0) & mask & data
        value = self.values.get(index, 0)
        value = (value & ~writable) | (data & writable)
        value &= ~clear
        self.values[index] = value

    def set_bits(self, index, bits):
        self.values[index] = self.values.get(index, 0) | bits

    def field(self, index, shift, width):
        return (self.values.get(index, 0) >> shift) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, seed, upstream=0, roles=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.upstream = upstream
        self.roles = roles or [ROLE_UP if p == upstream else ROLE_DOWN for p in range(NUM_PORTS)]
        self.p_queue = [deque() for _ in range(NUM_PORTS)]
        self.np_queue = [deque() for _ in range(NUM_PORTS)]
        self.ur_queue = [deque() for _ in range(NUM_PORTS)]
        self.out = [deque() for _ in range(NUM_PORTS)]
        self.notices = deque()
        self.log = deque()
        self.log_lost = 0
        self.ready_chance = [1.0] * NUM_PORTS
        self.errors = deque()
        self.link_up = [1] * NUM_PORTS
        self.link_speed = [5] * NUM_PORTS
        self.link_width = [8] * NUM_PORTS
        self.models = [BridgeModel(p, p == upstream) for p in range(NUM_PORTS)]
        self.capture = (0, 0)
        self.cycle = 0
        self.held = [None] * NUM_PORTS

    # Identity of each bridge
    def bridge_id(self, port):
        if port == self.upstream:
            bus, dev = self.capture
            return (bus << 8) | (dev << 3)
        sec_bus = self.models[self.upstream].field(IDX_BUS, 8, 8)
        return (sec_bus << 8) | (port << 3)

    def drive_static(self):
        dut = self.dut
        roles = 0
        for port, role in enumerate(self.roles):
            roles |= role << (2 * port)
        dut.i_role_bits.value = roles
        dut.i_upstream_port.value = self.upstream
        dut.i_event_msi.value = 0
        dut.i_link_up.value = sum(bit << p for p, bit in enumerate(self.link_up))
        dut.i_link_speed_bits.value = sum(s << (4 * p) for p, s in enumerate(self.link_speed))
        dut.i_link_width_bits.value = sum(w << (6 * p) for p, w in enumerate(self.link_width))
        for port in range(NUM_PORTS):
            self.models[port].link = (self.link_up[port], self.link_speed[port],
                                      self.link_width[port])

    def drive_queues(self):
        dut = self.dut
        p_valid = p_cls = p_data = 0
        np_valid = np_ur = np_cls = np_data = 0
        ur_valid = ur_src = ur_data = 0
        ready = 0
        for port in range(NUM_PORTS):
            if self.p_queue[port]:
                cls, cell = self.p_queue[port][0]
                p_valid |= 1 << port
                p_cls |= cls << (2 * port)
                p_data |= cell << (CELL_W * port)
            if self.np_queue[port]:
                cls, ur, cell = self.np_queue[port][0]
                np_valid |= 1 << port
                np_ur |= ur << port
                np_cls |= cls << (2 * port)
                np_data |= cell << (CELL_W * port)
            if self.ur_queue[port]:
                src, cell = self.ur_queue[port][0]
                ur_valid |= 1 << port
                ur_src |= src << (4 * port)
                ur_data |= cell << (CELL_W * port)
            if self.rng.random() < self.ready_chance[port]:
                ready |= 1 << port
        dut.i_p_valid.value = p_valid
        dut.i_p_cls.value = p_cls
        dut.i_p_data.value = p_data
        dut.i_np_valid.value = np_valid
        dut.i_np_ur.value = np_ur
        dut.i_np_cls.value = np_cls
        dut.i_np_data.value = np_data
        dut.i_ur_valid.value = ur_valid
        dut.i_ur_src.value = ur_src
        dut.i_ur_data.value = ur_data
        dut.i_tlp_ready.value = ready

    def drive_errors(self):
        valid = kind = hdr = 0
        if self.errors:
            for port, seg, err_kind, header in self.errors.popleft():
                lane = 2 * port + seg
                valid |= 1 << lane
                kind |= err_kind << (3 * lane)
                hdr |= header << (128 * lane)
        self.dut.i_err_valid.value = valid
        self.dut.i_err_kind.value = kind
        self.dut.i_err_hdr.value = hdr

    async def run(self):
        """Present queue heads, take pops and collect every output, once a cycle."""
        dut = self.dut
        while True:
            self.drive_queues()
            self.drive_errors()
            await ReadOnly()
            if not int(dut.i_rst_n.value):
                assert int(dut.o_tlp_valid.value) == 0, "TLP presented during reset"
                assert int(dut.o_local_np_pop.value) == 0 and int(dut.o_local_p_pop.value) == 0
                assert int(dut.o_ur_ready.value) == 0, "discard taken during reset"
                self.held = [None] * NUM_PORTS
                await RisingEdge(dut.i_clk)
                self.cycle += 1
                continue
            np_pop = int(dut.o_local_np_pop.value)
            p_pop = int(dut.o_local_p_pop.value)
            ur_ready = int(dut.o_ur_ready.value)
            valid = int(dut.o_tlp_valid.value)
            ready = int(dut.i_tlp_ready.value)
            if valid:
                data = to_int(dut.o_tlp_data.value)
                cls = int(dut.o_tlp_cls.value)
                dwords = to_int(dut.o_tlp_dwords.value)
            for port in range(NUM_PORTS):
                if np_pop >> port & 1:
                    assert self.np_queue[port], f"pop of empty NP queue {port}"
                    self.np_queue[port].popleft()
                if p_pop >> port & 1:
                    assert self.p_queue[port], f"pop of empty P queue {port}"
                    self.p_queue[port].popleft()
                if ur_ready >> port & 1 and self.ur_queue[port]:
                    self.ur_queue[port].popleft()
                if valid >> port & 1:
                    tlp = ((cls >> (2 * port)) & 3, (dwords >> (4 * port)) & 0xF,
                           (data >> (CELL_W * port)) & ((1 << CELL_W) - 1))
                    if self.held[port] is not None:
                        assert tlp == self.held[port], f"port {port} changed a presented TLP"
                    if ready >> port & 1:
                        self.out[port].append(tlp)
                        self.held[port] = None
                    else:
                        self.held[port] = tlp
                else:
                    assert self.held[port] is None, f"port {port} dropped a presented TLP"
            if int(dut.o_notice_valid.value):
                self.notices.append((int(dut.o_notice_port.value), to_int(dut.o_notice_data.value)))
            valid = int(dut.o_log_valid.value)
            for lane in range(2):
                if valid >> lane & 1:
                    self.log.append(((int(dut.o_log_port.value) >> (4 * lane)) & 0xF,
                                     (int(dut.o_log_kind.value) >> (3 * lane)) & 0x7,
                                     (to_int(dut.o_log_hdr.value) >> (128 * lane)) & ((1 << 128) - 1)))
            self.log_lost += int(dut.o_log_lost.value)
            await RisingEdge(dut.i_clk)
            self.cycle += 1

    async def reset(self, cycles=4):
        dut = self.dut
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for model in self.models:
            model.reset()
        self.capture = (0, 0)
        self.held = [None] * NUM_PORTS

    def bridge_state(self, port):
        bits = (int(self.dut.o_bridge_bits.value) >> (BRIDGE_W * port)) & ((1 << BRIDGE_W) - 1)
        fields = {}
        shift = BRIDGE_W
        for name, width in (("id", 16), ("pri_bus", 8), ("sec_bus", 8), ("sub_bus", 8), ("mem_base", 12),
                            ("mem_limit", 12), ("pref_base", 44), ("pref_limit", 44),
                            ("mem_en", 1), ("bus_master_en", 1), ("mps", 3)):
            shift -= width
            fields[name] = (bits >> shift) & ((1 << width) - 1)
        return fields

    async def wait_out(self, port, count=1, limit=400):
        for _ in range(limit):
            if len(self.out[port]) >= count:
                return
            await RisingEdge(self.dut.i_clk)
        raise AssertionError(f"port {port}: {len(self.out[port])} of {count} TLPs after {limit} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)

    # Configuration access through the upstream port
    async def config(self, write, type1, dev, offset, be=0xF, data=0, fn=0, bus=None,
                     tag=None, rid=0x0000):
        if bus is None:
            bus = self.models[self.upstream].field(IDX_BUS, 8, 8) if type1 else 0
        tag = self.rng.randrange(256) if tag is None else tag
        request = cfg_request(write, type1, rid, tag, bus, dev, fn, offset, be, data,
                              tc=self.rng.randrange(8), attr=self.rng.randrange(4))
        start = len(self.out[self.upstream])
        self.np_queue[self.upstream].append((CLS_NP, 0, request))
        await self.wait_out(self.upstream, start + 1)
        return request, self.out[self.upstream][start]


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    bench = Bench(dut, seed, **kwargs)
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    bench.drive_static()
    bench.drive_queues()
    bench.drive_errors()
    await bench.reset()
    cocotb.start_soon(bench.run())
    await RisingEdge(dut.i_clk)
    return bench
