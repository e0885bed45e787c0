"""Management register tests against the register map."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

# Sizes of the harness, the full size unless the run sets smaller ones
NUM_PORTS = int(os.environ.get("NUM_PORTS", "16"))
NUM_PLANES = int(os.environ.get("NUM_PLANES", "4"))
NUM_VCS = 2

ROLE_DOWN, ROLE_UP, ROLE_ISW = 0, 1, 2
EVENT_MASK = ((1 << NUM_PLANES) - 1) | 0x70 | (((1 << NUM_PORTS) - 1) << 16)
ROLE_MASK = (1 << (2 * NUM_PORTS)) - 1

# Name, offset, access, reset, mask of defined bits
REGISTERS = [
    ("ID", 0x0000, "RO", 0x494E5357, 0xFFFFFFFF),
    ("VERSION", 0x0004, "RO", 0x00010000, 0xFFFFFFFF),
    ("CONFIG", 0x0008, "RO", NUM_PORTS | (NUM_PLANES << 8) | (NUM_VCS << 16), 0x0003071F),
    ("ROLE", 0x0010, "RW", 0x00000001, (1 << (2 * NUM_PORTS)) - 1),
    ("ROLE_ACTIVE", 0x0014, "RO", 0x00000001, (1 << (2 * NUM_PORTS)) - 1),
    ("UPSTREAM", 0x0018, "RO", 0x00000000, 0x0000010F),
    ("TC_VC", 0x0020, "RW", 0x00000000, 0xFF),
    ("TC_VC_ACTIVE", 0x0024, "RO", 0x00000000, 0xFF),
    ("PLANE_ENABLE", 0x0030, "RW", (1 << NUM_PLANES) - 1, (1 << NUM_PLANES) - 1),
    ("PLANE_STATE", 0x0034, "RO", 0x00000000, (1 << (2 * NUM_PLANES)) - 1),
    ("VC_POLICY", 0x0038, "RW", 0x00000000, 0x3),
    ("PROF_WINDOW", 0x0040, "RW", 2048, 0xFFFF),
    ("TOLERANCE", 0x0044, "RW", 16, 0xFF),
    ("PAIR_LIMIT", 0x0048, "RW", 64, 0xFF),
    ("CONG_THRESHOLD", 0x0050, "RW", 256, 0x3FF),
    ("CONG_HYSTERESIS", 0x0054, "RW", 64, 0x3FF),
    ("FLAG_THRESHOLD", 0x0058, "RW", 4, 0x1F),
    ("FLAG_HYSTERESIS", 0x005C, "RW", 2, 0x1F),
    ("NOTICE_INTERVAL", 0x0060, "RW", 1024, 0xFFFF),
    ("NOTICE_GLOBAL_INTERVAL", 0x0064, "RW", 64, 0xFFFF),
    ("NOTICE_VENDOR_ID", 0x0068, "RW", 0, 0xFFFF),
    ("VC_WEIGHT", 0x006C, "RW", 0x11, 0xFF),
    ("EVENT_STATUS", 0x0080, "W1C", 0, EVENT_MASK),
    ("EVENT_ENABLE", 0x0084, "RW", 0, EVENT_MASK),
    ("EVENT_PENDING", 0x0088, "RO", 0, EVENT_MASK),
    ("ERRLOG_COUNT", 0x00A0, "RO", 0, 0x1F),
    ("ERRLOG_OVERFLOW", 0x00A4, "RO", 0, 0xFFFF),
    ("ERRLOG_CTRL", 0x00A8, "WO", 0, 0x3),
    ("ERRLOG_INFO", 0x00B0, "RO", 0, 0x70F01),
    ("ERRLOG_HDR0", 0x00B4, "RO", 0, 0xFFFFFFFF),
    ("ERRLOG_HDR1", 0x00B8, "RO", 0, 0xFFFFFFFF),
    ("ERRLOG_HDR2", 0x00BC, "RO", 0, 0xFFFFFFFF),
    ("ERRLOG_HDR3", 0x00C0, "RO", 0, 0xFFFFFFFF),
    ("STATS_CTRL", 0x00E0, "WO", 0, 0x1),
]
REG = {name: (offset, access, reset, mask) for name, offset, access, reset, mask in REGISTERS}
STAT_WORDS = {0x00: "rx_tlps", 0x04: "rx_dwords", 0x08: "rx_drops",
              0x10: "tx_tlps", 0x14: "tx_dwords", 0x18: "tx_drops"}
# Peer notice words, two per port from 0x0100
PEER_WORDS = {0x0: "peer_notices", 0x4: "peer_last"}

# Settings record fields, most significant first
CFG_FIELDS = [
    ("plane_enable", 4), ("vc_adaptive", 2), ("prof_window", 16), ("tolerance", 8),
    ("pair_limit", 8), ("cong_threshold", 10), ("cong_hysteresis", 10),
    ("flag_threshold", 5), ("flag_hysteresis", 5), ("notice_interval", 16),
    ("notice_global_interval", 16), ("notice_vendor_id", 16), ("vc_weight", 8),
    ("role", 32), ("upstream_port", 4), ("tc_vc", 8),
]


def decode_cfg(value):
    fields = {}
    shift = sum(width for _, width in CFG_FIELDS)
    for name, width in CFG_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def strobe_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


def latch_roles(programmed):
    """Active roles, upstream port and error bit from the programmed roles."""
    roles = [(programmed >> (2 * p)) & 3 for p in range(NUM_PORTS)]
    ups = [p for p in range(NUM_PORTS) if roles[p] == ROLE_UP]
    upstream = ups[0] if ups else 0
    active = 0
    for p in range(NUM_PORTS):
        role = ROLE_ISW if roles[p] == ROLE_ISW else ROLE_DOWN
        if p == upstream:
            role = ROLE_UP
        active |= role << (2 * p)
    return active, upstream, int(len(ups) != 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus(dut, prefix=None,
                     signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                              "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
                     optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                                       "pslverr": "o_pslverr"})
        self.apb = ApbMaster(bus, dut.i_clk)
        self.apb.log.setLevel("WARNING")
        self.stats = [dict.fromkeys(list(STAT_WORDS.values()) + list(PEER_WORDS.values()), 0)
                      for _ in range(NUM_PORTS)]

    def idle_inputs(self):
        dut = self.dut
        dut.i_plane_state_bits.value = 0
        dut.i_plane_disabled_event.value = 0
        dut.i_disable_refused_event.value = 0
        dut.i_notice_event.value = 0
        dut.i_notice_valid.value = 0
        dut.i_notice_port.value = 0
        dut.i_notice_payload.value = 0
        dut.i_err_valid.value = 0
        dut.i_err_port.value = 0
        dut.i_err_kind.value = 0
        dut.i_err_hdr.value = 0
        dut.i_err1_valid.value = 0
        dut.i_err1_port.value = 0
        dut.i_err1_kind.value = 0
        dut.i_err1_hdr.value = 0
        dut.i_err_lost.value = 0
        dut.i_rx_stat_bits.value = 0
        dut.i_tx_stat_bits.value = 0

    async def reset(self, core=True, mgmt=True, cycles=3):
        dut = self.dut
        if core:
            dut.i_rst_n.value = 0
        if mgmt:
            dut.i_mgmt_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_mgmt_rst_n.value = 1

    async def read(self, offset, error=False):
        data = await self.apb.read(offset, error_expected=error)
        return int.from_bytes(data, "little") if isinstance(data, bytes) else int(data)

    async def write(self, offset, value, strobe=0xF, error=False):
        await self.apb.write(offset, value, strb=strobe, error_expected=error)

    async def expect(self, offset, value, what):
        got = await self.read(offset)
        assert got == value, f"{what}: read 0x{got:08x}, expected 0x{value:08x}"


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    bench = Bench(dut)
    bench.idle_inputs()
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    dut.i_paddr.value = 0
    dut.i_pwdata.value = 0
    dut.i_pstrb.value = 0
    await bench.reset()
    return bench


async def apb_direct(dut, write, offset, data=0, strobe=0xF):
    """Drive one transfer by hand from the next falling edge, returning data, error and waits."""
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = int(write)
    dut.i_paddr.value = offset
    dut.i_pwdata.value = data
    dut.i_pstrb.value = strobe if write else 0
    await RisingEdge(dut.i_clk)
    dut.i_penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.o_pready.value):
            break
        waits += 1
        await RisingEdge(dut.i_clk)
        assert waits < 50, "transfer never completed"
    rdata = int(dut.o_prdata.value)
    error = int(dut.o_pslverr.value)
    await RisingEdge(dut.i_clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    return rdata, error, waits


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value and the settings match it."""
    bench = await start(dut)
    for name, offset, _access, reset, _mask in REGISTERS:
        dut._log.info("reset value of %s", name)
        await bench.expect(offset, reset, name)
    for port in range(NUM_PORTS):
        for word in STAT_WORDS:
            await bench.expect(0x1000 + 0x20 * port + word, 0, f"stats {port}+{word:#x}")
        for word in PEER_WORDS:
            await bench.expect(0x0100 + 8 * port + word, 0, f"peer word {port}+{word:#x}")
    await ReadOnly()
    cfg = decode_cfg(int(dut.o_cfg_bits.value))
    expected = {"plane_enable": (1 << NUM_PLANES) - 1, "vc_adaptive": 0, "prof_window": 2048, "tolerance": 16,
                "pair_limit": 64, "cong_threshold": 256, "cong_hysteresis": 64,
                "flag_threshold": 4, "flag_hysteresis": 2, "notice_interval": 1024,
                "notice_global_interval": 64, "notice_vendor_id": 0, "vc_weight": 0x11,
                "role": 1, "upstream_port": 0, "tc_vc": 0}
    for name, value in expected.items():
        assert cfg[name] == value, f"setting {name} is {cfg[name]:#x}, expected {value:#x}"
    assert int(dut.o_irq.value) == 0
    dut._log.info("reset values and settings checked")


@cocotb.test()
async def undefined_addresses(dut):
    """Undefined, unaligned and out-of-range statistics offsets answer with an error."""
    bench = await start(dut)
    rng = random.Random(11)
    defined = {offset for _, offset, _, _, _ in REGISTERS}
    probes = [0x000C, 0x001C, 0x0090, 0x00C4, 0x00E4, 0x0FFC, 0x100C, 0x101C,
              0x0100 + 8 * NUM_PORTS, 0x00FC,
              0x1000 + 0x20 * NUM_PORTS, 0x1200, 0x2000, 0xFFFC, 0x0001, 0x0012, 0x1003]
    while len(probes) < 60:
        offset = rng.randrange(0, 0x10000)
        stats = 0x1000 <= offset < 0x1000 + 0x20 * NUM_PORTS and (offset & 0x1F) in STAT_WORDS
        stats = stats or (0x0100 <= offset < 0x0100 + 8 * NUM_PORTS and (offset & 0x7) in PEER_WORDS)
        if offset not in defined and not stats:
            probes.append(offset)
    for offset in probes:
        await bench.read(offset, error=True)
        await bench.write(offset, 0xFFFFFFFF, error=True)
    dut._log.info("%d undefined offsets answered with an error", len(probes))

    # Make sure none of those writes landed
    for name, offset, _access, reset, _mask in REGISTERS:
        await bench.expect(offset, reset, f"{name} after error writes")

    # Check the timing of a read and a write by hand
    _, error, waits = await apb_direct(dut, False, REG["ID"][0])
    assert waits == 1 and error == 0, f"read took {waits} wait states"
    _, error, waits = await apb_direct(dut, True, REG["TOLERANCE"][0], 0x55)
    assert waits == 1 and error == 0, f"write took {waits} wait states"
    _, error, waits = await apb_direct(dut, True, 0x0090, 0x55)
    assert waits == 1 and error == 1, "undefined write gave no error"
    await bench.expect(REG["TOLERANCE"][0], 0x55, "TOLERANCE after direct write")
    dut._log.info("one wait state on reads, writes and errors")


@cocotb.test()
async def access_types(dut):
    """Random writes with random strobes against a model of every register."""
    bench = await start(dut)
    rng = random.Random(23)
    model = {name: reset for name, _, _, reset, _ in REGISTERS}
    for step in range(400):
        name, offset, access, _reset, mask = rng.choice(REGISTERS)
        if name in ("ERRLOG_CTRL", "STATS_CTRL", "EVENT_STATUS"):
            continue
        value = rng.getrandbits(32)
        strobe = rng.randrange(16)
        await bench.write(offset, value, strobe)
        if access == "RW":
            keep = strobe_mask(strobe)
            model[name] = ((model[name] & ~keep) | (value & keep)) & mask
        await bench.expect(offset, model[name] if access != "WO" else 0, f"{name} step {step}")
        check = rng.choice(REGISTERS)
        if check[2] != "WO" and check[0] not in ("EVENT_STATUS",):
            await bench.expect(check[1], model[check[0]], f"{check[0]} step {step}")
    dut._log.info("400 random writes checked")

    # Live settings follow the registers at once
    await ReadOnly()
    cfg = decode_cfg(int(dut.o_cfg_bits.value))
    assert cfg["plane_enable"] == model["PLANE_ENABLE"]
    assert cfg["vc_adaptive"] == model["VC_POLICY"]
    assert cfg["prof_window"] == model["PROF_WINDOW"]
    assert cfg["tolerance"] == model["TOLERANCE"]
    assert cfg["pair_limit"] == model["PAIR_LIMIT"]
    assert cfg["cong_threshold"] == model["CONG_THRESHOLD"]
    assert cfg["cong_hysteresis"] == model["CONG_HYSTERESIS"]
    assert cfg["flag_threshold"] == model["FLAG_THRESHOLD"]
    assert cfg["flag_hysteresis"] == model["FLAG_HYSTERESIS"]
    assert cfg["notice_interval"] == model["NOTICE_INTERVAL"]
    assert cfg["notice_global_interval"] == model["NOTICE_GLOBAL_INTERVAL"]
    assert cfg["notice_vendor_id"] == model["NOTICE_VENDOR_ID"]
    assert cfg["vc_weight"] == model["VC_WEIGHT"]

    # Roles and map stay at their latched values without a core reset
    assert cfg["role"] == 1 and cfg["tc_vc"] == 0
    dut._log.info("live settings follow, latched settings hold")

    # Plane states are shown as the balancer reports them
    await RisingEdge(dut.i_clk)
    for _ in range(8):
        states = 0
        for plane in range(NUM_PLANES):
            states |= rng.randrange(3) << (2 * plane)
        dut.i_plane_state_bits.value = states
        await bench.expect(REG["PLANE_STATE"][0], states, "PLANE_STATE")
    dut._log.info("plane states checked")


async def pulse(dut, signal, value):
    await FallingEdge(dut.i_clk)
    signal.value = value
    await FallingEdge(dut.i_clk)
    signal.value = 0


@cocotb.test()
async def events_and_interrupt(dut):
    """Event bits set from pulses, clear on writing 1 and drive the interrupt when enabled."""
    bench = await start(dut)
    rng = random.Random(31)
    status_offset = REG["EVENT_STATUS"][0]
    enable_offset = REG["EVENT_ENABLE"][0]
    pending_offset = REG["EVENT_PENDING"][0]
    model = 0
    enable = 0
    for step in range(120):
        choice = rng.randrange(5)
        if choice == 0:
            bits = rng.randrange(1, 1 << NUM_PLANES)
            await pulse(dut, dut.i_plane_disabled_event, bits)
            model |= bits
        elif choice == 1:
            await pulse(dut, dut.i_disable_refused_event, 1)
            model |= 1 << 4
        elif choice == 2:
            bits = rng.randrange(1, 1 << NUM_PORTS)
            await pulse(dut, dut.i_notice_event, bits)
            model |= bits << 16
        elif choice == 3:
            value = rng.getrandbits(32)
            strobe = rng.randrange(16)
            await bench.write(status_offset, value, strobe)
            model &= ~(value & strobe_mask(strobe))
        else:
            enable = rng.getrandbits(32) & EVENT_MASK
            await bench.write(enable_offset, enable)
        model &= EVENT_MASK
        await bench.expect(status_offset, model, f"EVENT_STATUS step {step}")
        await bench.expect(pending_offset, model & enable, f"EVENT_PENDING step {step}")
        await ReadOnly()
        assert int(dut.o_irq.value) == int(model & enable != 0), f"o_irq at step {step}"
        await RisingEdge(dut.i_clk)
    dut._log.info("120 event steps checked")

    # A hardware set wins over a clear in the same cycle
    await bench.write(status_offset, 0xFFFFFFFF)
    await bench.write(enable_offset, 1 << 4)
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_pwrite.value = 1
    dut.i_paddr.value = status_offset
    dut.i_pwdata.value = 1 << 4
    dut.i_pstrb.value = 0xF
    await RisingEdge(dut.i_clk)
    dut.i_penable.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_disable_refused_event.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_disable_refused_event.value = 0
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    await bench.expect(status_offset, 1 << 4, "set against clear")
    dut._log.info("hardware set wins over a clear")


def random_header(rng):
    return rng.getrandbits(128)


async def push_error(dut, port, kind, header):
    await FallingEdge(dut.i_clk)
    dut.i_err_valid.value = 1
    dut.i_err_port.value = port
    dut.i_err_kind.value = kind
    dut.i_err_hdr.value = header
    await FallingEdge(dut.i_clk)
    dut.i_err_valid.value = 0


@cocotb.test()
async def error_log_lanes(dut):
    """Two entries a cycle and lost counts: every error is logged or counted, in lane order."""
    bench = await start(dut)
    rng = random.Random(43)
    log = []
    overflow = 0
    for step in range(200):
        await FallingEdge(dut.i_clk)
        entries = [(rng.randrange(NUM_PORTS), rng.randrange(1, 6), random_header(rng))
                   if rng.random() < 0.5 else None for _ in range(2)]
        lost = rng.choice((0, 0, 0, 1, 5, 32))
        for lane, entry in enumerate(entries):
            prefix = "i_err" if lane == 0 else "i_err1"
            getattr(dut, f"{prefix}_valid").value = int(entry is not None)
            if entry is not None:
                getattr(dut, f"{prefix}_port").value = entry[0]
                getattr(dut, f"{prefix}_kind").value = entry[1]
                getattr(dut, f"{prefix}_hdr").value = entry[2]
                if len(log) < 16:
                    log.append(entry)
                else:
                    overflow += 1
        dut.i_err_lost.value = lost
        overflow = min(overflow + lost, 0xFFFF)
        await FallingEdge(dut.i_clk)
        bench.idle_inputs()
        if step % 3 == 0:
            info = await bench.read(REG["ERRLOG_INFO"][0])
            words = [await bench.read(REG[f"ERRLOG_HDR{n}"][0]) for n in range(4)]
            if log:
                port, kind, header = log.pop(0)
                assert info == 1 | (port << 8) | (kind << 16), f"info 0x{info:x} at step {step}"
                assert words == [(header >> (32 * n)) & 0xFFFFFFFF for n in range(4)], \
                    f"header words at step {step}"
        await bench.expect(REG["ERRLOG_COUNT"][0], len(log), f"ERRLOG_COUNT step {step}")
        await bench.expect(REG["ERRLOG_OVERFLOW"][0], overflow, f"ERRLOG_OVERFLOW step {step}")
    dut._log.info("200 steps of two-lane log traffic checked, %d lost", overflow)
    while log:
        port, kind, header = log.pop(0)
        info = await bench.read(REG["ERRLOG_INFO"][0])
        assert info == 1 | (port << 8) | (kind << 16), f"info 0x{info:x} while draining"
        await bench.write(REG["ERRLOG_CTRL"][0], 1)
    await bench.expect(REG["ERRLOG_COUNT"][0], 0, "drained")


@cocotb.test()
async def error_log(dut):
    """Entries come out in order, pop by reading the last word or by command, and overflow."""
    bench = await start(dut)
    rng = random.Random(41)
    log = []
    overflow = 0
    for step in range(300):
        action = rng.randrange(4)
        if action <= 1:
            entry = (rng.randrange(NUM_PORTS), rng.randrange(1, 6), random_header(rng))
            await push_error(dut, *entry)
            if len(log) < 16:
                log.append(entry)
            else:
                overflow = min(overflow + 1, 0xFFFF)
        elif action == 2:
            info = await bench.read(REG["ERRLOG_INFO"][0])
            words = [await bench.read(REG[f"ERRLOG_HDR{n}"][0]) for n in range(4)]
            if log:
                port, kind, header = log.pop(0)
                assert info == 1 | (port << 8) | (kind << 16), f"info 0x{info:x} at step {step}"
                assert words == [(header >> (32 * n)) & 0xFFFFFFFF for n in range(4)], \
                    f"header words at step {step}"
            else:
                assert info == 0 and words == [0, 0, 0, 0], "empty log reads non-zero"
        else:
            await bench.write(REG["ERRLOG_CTRL"][0], 1)
            if log:
                log.pop(0)
        await bench.expect(REG["ERRLOG_COUNT"][0], len(log), f"ERRLOG_COUNT step {step}")
        await bench.expect(REG["ERRLOG_OVERFLOW"][0], overflow, f"ERRLOG_OVERFLOW step {step}")
    status = await bench.read(REG["EVENT_STATUS"][0])
    assert status & (1 << 5), "ERROR_LOGGED not set"
    assert bool(status & (1 << 6)) == (overflow > 0), "LOG_OVERFLOW does not match"
    dut._log.info("300 log steps checked, %d lost", overflow)

    # Clear the overflow count
    await bench.write(REG["ERRLOG_CTRL"][0], 2)
    await bench.expect(REG["ERRLOG_OVERFLOW"][0], 0, "overflow after clear")
    await bench.expect(REG["ERRLOG_COUNT"][0], len(log), "count kept by overflow clear")

    # Reading the last word of an empty log pops nothing
    while log:
        await bench.read(REG["ERRLOG_HDR3"][0])
        log.pop(0)
    await bench.read(REG["ERRLOG_HDR3"][0])
    await bench.expect(REG["ERRLOG_COUNT"][0], 0, "empty count")
    dut._log.info("overflow clear and empty pop checked")


@cocotb.test()
async def statistics(dut):
    """Random per-cycle counts add up, drops saturate and the clear command works."""
    bench = await start(dut)
    rng = random.Random(53)
    model = bench.stats

    event = [0]

    async def drive(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            # A terminated peer notice raises its port's event in the cycle after it is seen
            dut.i_notice_event.value = event[0]
            event[0] = 0
            dut.i_notice_valid.value = 0
            if rng.random() < 0.2:
                port = rng.randrange(NUM_PORTS)
                payload = rng.getrandbits(32)
                dut.i_notice_valid.value = 1
                dut.i_notice_port.value = port
                dut.i_notice_payload.value = payload
                event[0] = 1 << port
                model[port]["peer_notices"] += 1
                model[port]["peer_last"] = payload
            rx_bits = 0
            tx_bits = 0
            for port in range(NUM_PORTS):
                rx = (rng.randrange(4), rng.randrange(256), rng.randrange(4))
                tx = (rng.randrange(4), rng.randrange(256), rng.randrange(4))
                rx_bits |= ((rx[0] << 10) | (rx[1] << 2) | rx[2]) << (12 * port)
                tx_bits |= ((tx[0] << 10) | (tx[1] << 2) | tx[2]) << (12 * port)
                model[port]["rx_tlps"] += rx[0]
                model[port]["rx_dwords"] += rx[1]
                model[port]["rx_drops"] += rx[2]
                model[port]["tx_tlps"] += tx[0]
                model[port]["tx_dwords"] += tx[1]
                model[port]["tx_drops"] += tx[2]
            dut.i_rx_stat_bits.value = rx_bits
            dut.i_tx_stat_bits.value = tx_bits
        await FallingEdge(dut.i_clk)
        dut.i_rx_stat_bits.value = 0
        dut.i_tx_stat_bits.value = 0
        dut.i_notice_valid.value = 0
        dut.i_notice_event.value = event[0]
        event[0] = 0
        await FallingEdge(dut.i_clk)
        dut.i_notice_event.value = 0

    async def check(what):
        for port in range(NUM_PORTS):
            for word, name in STAT_WORDS.items():
                expected = model[port][name]
                expected = min(expected, 0xFFFFFFFF) if "drops" in name else expected & 0xFFFFFFFF
                await bench.expect(0x1000 + 0x20 * port + word, expected,
                                   f"{what}: port {port} {name}")
            for word, name in PEER_WORDS.items():
                await bench.expect(0x0100 + 8 * port + word, model[port][name],
                                   f"{what}: port {port} {name}")

    await drive(500)
    await check("after 500 cycles")
    dut._log.info("500 cycles of counts checked")

    # Clear every counter
    await bench.write(REG["STATS_CTRL"][0], 1)
    for port in range(NUM_PORTS):
        for name in list(STAT_WORDS.values()) + list(PEER_WORDS.values()):
            model[port][name] = 0
    await check("after clear")

    await drive(100)
    await check("after 100 more cycles")
    dut._log.info("clear checked")

    # Preload counters near their limits to check wrapping and saturation
    await FallingEdge(dut.i_clk)
    near = 0xFFFFFFFF - 40
    for port in (0, NUM_PORTS - 1):
        for counter in (0, 2, 4, 5):
            cell = dut.u_mgmt.g_stats[port].g_counter[counter].u_counter
            cell.high_r.value = near >> 16
            cell.low_r.value = near & 0xFFFF
            cell.carry_r.value = 0
        model[port]["rx_tlps"] = near
        model[port]["rx_drops"] = near
        model[port]["tx_dwords"] = near
        model[port]["tx_drops"] = near
    await drive(60)
    await check("after preload")
    for port in (0, NUM_PORTS - 1):
        assert model[port]["rx_drops"] > 0xFFFFFFFF and model[port]["tx_dwords"] > 0xFFFFFFFF
    dut._log.info("wrapping and saturating counters checked")


@cocotb.test()
async def management_reset_alone(dut):
    """A management reset restores the settings, leaves the latched ones and stalls the bus."""
    bench = await start(dut)
    await bench.write(REG["ROLE"][0], (ROLE_UP << 6) | (ROLE_ISW << 8))
    await bench.write(REG["TC_VC"][0], 0xF0)
    await bench.reset(core=True, mgmt=False)
    active, upstream, error = latch_roles((ROLE_UP << 6) | (ROLE_ISW << 8))
    await bench.expect(REG["ROLE_ACTIVE"][0], active, "ROLE_ACTIVE after core reset")
    await bench.expect(REG["UPSTREAM"][0], upstream | (error << 8), "UPSTREAM after core reset")
    await bench.write(REG["PROF_WINDOW"][0], 0x1234)
    await bench.write(REG["EVENT_ENABLE"][0], 0x20)
    await push_error(dut, 3, 1, 0x1234)
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_irq.value) == 1, "no interrupt before the reset"
    await RisingEdge(dut.i_clk)

    # Keep one TLP a cycle arriving on port 0 through the reset
    traffic = {"on": True, "counted": 0}

    async def count_traffic():
        while traffic["on"]:
            await FallingEdge(dut.i_clk)
            dut.i_rx_stat_bits.value = 1 << 10
            await RisingEdge(dut.i_clk)
            traffic["counted"] = traffic["counted"] + 1 if int(dut.i_mgmt_rst_n.value) else 0
        await FallingEdge(dut.i_clk)
        dut.i_rx_stat_bits.value = 0

    traffic_task = cocotb.start_soon(count_traffic())

    # Reset the management block in the middle of a transfer
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_pwrite.value = 0
    dut.i_paddr.value = REG["PROF_WINDOW"][0]
    await FallingEdge(dut.i_clk)
    dut.i_penable.value = 1
    dut.i_mgmt_rst_n.value = 0
    dut.i_err_valid.value = 1
    for cycle in range(4):
        if cycle == 3:
            dut.i_err_valid.value = 0
        await ReadOnly()
        assert int(dut.o_pready.value) == 0, "o_pready high during management reset"
        assert int(dut.o_irq.value) == 0, "o_irq high during management reset"
        cfg = decode_cfg(int(dut.o_cfg_bits.value))
        await FallingEdge(dut.i_clk)
    cfg = decode_cfg(int(dut.o_cfg_bits.value))
    assert cfg["role"] == active and cfg["upstream_port"] == upstream, "roles changed"
    assert cfg["tc_vc"] == 0xF0, "map changed by management reset"
    assert cfg["prof_window"] == 2048, "profiler window not reset"

    # The waiting transfer completes after the reset with the reset value
    dut.i_mgmt_rst_n.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.o_pready.value):
            break
        waits += 1
        await FallingEdge(dut.i_clk)
    assert int(dut.o_prdata.value) == 2048, "held read returned the wrong value"
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut._log.info("held transfer completed %d cycles after release", waits)

    # Only the traffic after the release is counted, and errors during reset are not logged
    for _ in range(20):
        await RisingEdge(dut.i_clk)
    traffic["on"] = False
    await traffic_task
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    await bench.expect(0x1000, traffic["counted"], "RX_TLPS of port 0 after the reset")
    await bench.expect(REG["ERRLOG_COUNT"][0], 0, "errors presented during reset")
    dut._log.info("%d TLPs counted after release, none during the reset", traffic["counted"])

    # Access in the first cycle after a management reset
    await FallingEdge(dut.i_clk)
    dut.i_mgmt_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    dut.i_mgmt_rst_n.value = 1
    _, error, waits = await apb_direct(dut, True, REG["TOLERANCE"][0], 0x77)
    assert error == 0 and waits == 1, "first write after reset misbehaved"
    rdata, error, waits = await apb_direct(dut, False, REG["TOLERANCE"][0])
    assert rdata == 0x77 and error == 0 and waits == 1, "first read after reset misbehaved"
    await bench.expect(REG["ROLE"][0], 1, "ROLE after management reset")
    await bench.expect(REG["ROLE_ACTIVE"][0], active, "ROLE_ACTIVE kept")
    await bench.expect(REG["TC_VC_ACTIVE"][0], 0xF0, "TC_VC_ACTIVE kept")
    await bench.expect(REG["ERRLOG_COUNT"][0], 0, "error log after management reset")
    await bench.expect(REG["EVENT_STATUS"][0], 0, "events after management reset")
    dut._log.info("management reset alone checked")


@cocotb.test()
async def core_reset_latches_roles(dut):
    """Roles and map take effect only at a core reset, with the upstream rules."""
    bench = await start(dut)
    rng = random.Random(67)
    cases = [0, 1, 1 << 2, (1 << 2) | (1 << 10), 0xFFFFFFFF, 0xAAAAAAAA, 0x55555555]
    cases += [rng.getrandbits(32) for _ in range(8)]
    latched = latch_roles(1)
    latched_map = 0
    for roles in cases:
        roles &= ROLE_MASK
        tc_map = rng.getrandbits(8)
        await bench.write(REG["ROLE"][0], roles)
        await bench.write(REG["TC_VC"][0], tc_map)
        active, upstream, error = latched
        await bench.expect(REG["ROLE_ACTIVE"][0], active, "ROLE_ACTIVE before core reset")
        await bench.expect(REG["TC_VC_ACTIVE"][0], latched_map, "TC_VC_ACTIVE before core reset")

        # Reset the core alone, then access in its first cycle after
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        await RisingEdge(dut.i_clk)
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        rdata, error_bit, waits = await apb_direct(dut, False, REG["ROLE_ACTIVE"][0])
        latched = latch_roles(roles)
        latched_map = tc_map
        active, upstream, error = latched
        assert rdata == active and error_bit == 0 and waits == 1, \
            f"ROLE_ACTIVE 0x{rdata:08x}, expected 0x{active:08x} for roles 0x{roles:08x}"
        await bench.expect(REG["UPSTREAM"][0], upstream | (error << 8), f"UPSTREAM for 0x{roles:08x}")
        await bench.expect(REG["TC_VC_ACTIVE"][0], tc_map, "TC_VC_ACTIVE after core reset")
        await bench.expect(REG["ROLE"][0], roles & ROLE_MASK, "ROLE kept through core reset")
        await ReadOnly()
        cfg = decode_cfg(int(dut.o_cfg_bits.value))
        assert cfg["role"] == active and cfg["upstream_port"] == upstream and cfg["tc_vc"] == tc_map
        await RisingEdge(dut.i_clk)
        dut._log.info("roles 0x%08x latched as 0x%08x, upstream %d, error %d",
                      roles, active, upstream, error)


@cocotb.test()
async def event_msi_requests(dut):
    """One MSI request each time an enabled event becomes pending."""
    bench = await start(dut)
    pulses = []

    async def count():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_event_msi.value):
                pulses.append(1)

    counter = cocotb.start_soon(count())
    await pulse(dut, dut.i_disable_refused_event, 1)
    await bench.write(REG["EVENT_ENABLE"][0], 1 << 4)
    await bench.write(REG["EVENT_STATUS"][0], 0xFFFFFFFF)
    assert len(pulses) == 0, "MSI request for a disabled event"
    await pulse(dut, dut.i_disable_refused_event, 1)
    await bench.write(REG["TOLERANCE"][0], 1)
    assert len(pulses) == 1, f"{len(pulses)} requests for one event"
    await pulse(dut, dut.i_disable_refused_event, 1)
    await bench.write(REG["TOLERANCE"][0], 1)
    assert len(pulses) == 1, "request for an event already pending"
    await bench.write(REG["EVENT_STATUS"][0], 1 << 4)
    await pulse(dut, dut.i_disable_refused_event, 1)
    await pulse(dut, dut.i_notice_event, 1 << 3)
    await bench.write(REG["TOLERANCE"][0], 1)
    assert len(pulses) == 2, "no request after the event was cleared"
    counter.cancel()
    dut._log.info("MSI requests follow newly pending enabled events")


@cocotb.test()
async def c_header_offsets(dut):
    """The C register header gives the same offsets and field positions as the register map."""
    import pathlib
    import re

    header = pathlib.Path(__file__).resolve().parents[3] / "sw" / "ins_regs.h"
    defines = {}
    for line in header.read_text().splitlines():
        match = re.match(r"#define\s+INS_(\w+)\s+\(?0x([0-9A-Fa-f]+)u\)?\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 16)
    for name, offset, _access, _reset, _mask in REGISTERS:
        if name.startswith("ERRLOG_HDR"):
            continue
        assert defines.get(name) == offset, f"{name}: header 0x{defines.get(name, -1):x}, map 0x{offset:x}"
    assert defines["ID_VALUE"] == REG["ID"][2]
    assert defines["UPSTREAM_ERROR_MASK"] == 1 << 8
    assert defines["EVENT_DISABLE_REFUSED_MASK"] == 1 << 4
    assert defines["EVENT_ERROR_LOGGED_MASK"] == 1 << 5
    assert defines["EVENT_LOG_OVERFLOW_MASK"] == 1 << 6
    assert defines["ERRLOG_INFO_PORT_MASK"] == 0xF00 and defines["ERRLOG_INFO_KIND_MASK"] == 0x70000
    assert defines["STATS_TX_DROPS"] == 0x18
    text = header.read_text()
    assert "INS_PEER_NOTICES(p)             (0x0100u + 8u * (p))" in text
    assert "INS_PEER_LAST(p)                (0x0104u + 8u * (p))" in text
    dut._log.info("%d header offsets agree with the register map", len(REGISTERS) - 4)
