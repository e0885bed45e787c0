"""Configuration space and enumeration of the virtual bridges."""
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cfg_bench import (CLS_CPL, IDX_BUS, IDX_COMMAND, IDX_MEM, IDX_PREF, NUM_PORTS, ROLE_ISW,
                       completion_for, dwords_of, start)

# Dword indices with any defined bit, the rest of the first 256 bytes read 0
DEFINED = [0, 1, 2, 3, 6, 7, 8, 9, 10, 11, 13, 15, 16, 17, 18, 19, 20, 27, 28, 32, 33, 34, 35]


def check_completion(bench, request, tlp, completer, status, data=None, what=""):
    cls, dwords, cell = tlp
    expected = completion_for(request, completer, status, data)
    got = dwords_of(cell, len(expected))
    assert cls == CLS_CPL, f"{what}: class {cls}"
    assert dwords == len(expected), f"{what}: {dwords} dwords, expected {len(expected)}"
    assert got == expected, f"{what}: got {[hex(d) for d in got]}, expected {[hex(d) for d in expected]}"
    assert cell >> (32 * len(expected)) == 0, f"{what}: data past the completion"


async def read_check(bench, port, index, what=""):
    """Read one dword of a bridge and compare it with the model."""
    type1 = port != bench.upstream
    request, tlp = await bench.config(False, type1, port if type1 else 0, 4 * index)
    model = bench.models[port]
    check_completion(bench, request, tlp, bench.bridge_id(port), 0, model.read(index),
                     f"{what} bridge {port} dword {index}")


async def write(bench, port, index, value, be=0xF):
    type1 = port != bench.upstream
    request, tlp = await bench.config(True, type1, port if type1 else 0, 4 * index, be, value)
    completer = bench.bridge_id(port)
    bench.models[port].write(index, be, value)
    check_completion(bench, request, tlp, completer, 0, None, f"write bridge {port} dword {index}")


async def enumerate_switch(bench, base_bus=1):
    """Give the switch bus numbers and windows the way a root complex does."""
    up = bench.upstream
    request, tlp = await bench.config(True, False, 0, 4 * IDX_BUS, 0xF,
                                      (0xFF << 16) | (base_bus << 8), bus=0x00)
    bench.models[up].write(IDX_BUS, 0xF, (0xFF << 16) | (base_bus << 8))
    bench.capture = (0x00, 0)
    check_completion(bench, request, tlp, bench.bridge_id(up), 0, None, "bus number write")
    bus = base_bus + 1
    for port in range(NUM_PORTS):
        if port == up:
            continue
        await write(bench, port, IDX_BUS, (bus << 16) | (bus << 8) | base_bus)
        await write(bench, port, IDX_MEM, ((0x800 + port) << 20) | ((0x800 + port) << 4))
        await write(bench, port, IDX_PREF, ((0x100 + port) << 20) | ((0x100 + port) << 4))
        await write(bench, port, 10, 0x40 + port)
        await write(bench, port, 11, 0x40 + port)
        await write(bench, port, IDX_COMMAND, 0x6)
        bus += 1
    await write(bench, up, IDX_BUS, ((bus - 1) << 16) | (base_bus << 8))
    await write(bench, up, IDX_MEM, (0x80F << 20) | (0x800 << 4))
    await write(bench, up, IDX_COMMAND, 0x6)


@cocotb.test()
async def enumeration(dut):
    """A root complex finds every bridge, gives out bus numbers and windows, and routing follows."""
    bench = await start(dut, seed=3, upstream=3)
    up = bench.upstream

    # Probe the upstream bridge before it has a bus number
    for index in (0, 2, 3, 13, 16, 17, 19):
        await read_check(bench, up, index, "probe")
    dut._log.info("upstream bridge probed")

    # Capture the bus and device number from a Type 0 write
    request, tlp = await bench.config(True, False, 0x05, 0x3C, 0x1, 0x5A, bus=0x42)
    bench.models[up].write(15, 0x1, 0x5A)
    bench.capture = (0x42, 0x05)
    check_completion(bench, request, tlp, bench.bridge_id(up), 0, None, "capture write")
    assert bench.bridge_id(up) == 0x4228
    await read_check(bench, up, 15, "after capture")
    dut._log.info("bus and device number captured from a Type 0 write")

    await enumerate_switch(bench)
    dut._log.info("bus numbers and windows assigned")

    # Scan the secondary bus, functions other than 0 and absent devices complete with UR
    for dev in range(32):
        for fn in (0, 1):
            request, tlp = await bench.config(False, True, dev, 0, fn=fn)
            present = dev < NUM_PORTS and dev != up and fn == 0
            if present:
                check_completion(bench, request, tlp, bench.bridge_id(dev), 0, bench.models[dev].read(0),
                                 f"scan {dev}.{fn}")
            else:
                check_completion(bench, request, tlp, bench.bridge_id(up), 1, None, f"scan {dev}.{fn}")
    dut._log.info("secondary bus scanned")

    # Routing state follows the registers
    await ReadOnly()
    bus = 2
    for port in range(NUM_PORTS):
        state = bench.bridge_state(port)
        expect_id = bench.bridge_id(port)
        assert state["id"] == expect_id, f"bridge {port} ID {state['id']:#06x}, expected {expect_id:#06x}"
        if port == up:
            assert state["sec_bus"] == 1 and state["sub_bus"] == 1 + NUM_PORTS - 1
            assert state["mem_base"] == 0x800 and state["mem_limit"] == 0x80F
            assert state["mem_en"] == 1 and state["bus_master_en"] == 1
            continue
        assert state["pri_bus"] == 1 and state["sec_bus"] == bus and state["sub_bus"] == bus, \
            f"bridge {port} bus numbers {state}"
        assert state["mem_base"] == 0x800 + port and state["mem_limit"] == 0x800 + port
        assert state["pref_base"] == ((0x40 + port) << 12) | (0x100 + port)
        assert state["pref_limit"] == ((0x40 + port) << 12) | (0x100 + port)
        assert state["mem_en"] == 1 and state["bus_master_en"] == 1 and state["mps"] == 0
        bus += 1
    await RisingEdge(dut.i_clk)
    dut._log.info("routing state checked on every bridge")


@cocotb.test()
async def register_semantics(dut):
    """Random writes with random byte enables to every register of random bridges."""
    bench = await start(dut, seed=5, upstream=0)
    rng = bench.rng
    await enumerate_switch(bench)

    # Read every dword of a few bridges, including the undefined ones
    for port in (0, 1, NUM_PORTS - 1):
        for index in range(64):
            await read_check(bench, port, index, "sweep")
    dut._log.info("every dword of three bridges read")

    for step in range(300):
        port = rng.randrange(NUM_PORTS)
        index = rng.choice(DEFINED + [4, 5, 12, 14, 21, 40, 63])
        value = rng.getrandbits(32)
        be = rng.randrange(16)
        if index == 15:
            value &= ~(1 << 22)
        if index == IDX_BUS and port == bench.upstream:
            value = (value & ~0xFF00) | (bench.models[port].read(IDX_BUS) & 0xFF00)
        await write(bench, port, index, value, be)
        await read_check(bench, port, index, f"step {step}")
        if step % 50 == 49:
            dut._log.info("%d random register writes checked", step + 1)

    # Extended configuration space reads 0 and ignores writes
    for offset in (0x100, 0x104, 0x400, 0xFFC):
        request, tlp = await bench.config(True, False, 0, offset, 0xF, 0xFFFFFFFF)
        check_completion(bench, request, tlp, bench.bridge_id(0), 0, None, "extended write")
        request, tlp = await bench.config(False, False, 0, offset)
        check_completion(bench, request, tlp, bench.bridge_id(0), 0, 0, "extended read")
    for index in DEFINED:
        await read_check(bench, 0, index, "after extended writes")
    dut._log.info("extended space reads 0 and ignores writes")


@cocotb.test()
async def back_to_back_requests(dut):
    """Queued requests under output backpressure complete in order with the right data."""
    upstream, inter_switch = NUM_PORTS * 9 // 16, NUM_PORTS * 3 // 4
    bench = await start(dut, seed=7, upstream=upstream,
                        roles=[ROLE_ISW if p == inter_switch else (1 if p == upstream else 0)
                               for p in range(NUM_PORTS)])
    rng = bench.rng
    await enumerate_switch(bench)
    up = bench.upstream
    bench.ready_chance[up] = 0.3
    expected = []
    start_count = len(bench.out[up])
    sec_bus = bench.models[up].field(IDX_BUS, 8, 8)
    from cfg_bench import cfg_request
    for _ in range(60):
        port = rng.randrange(NUM_PORTS)
        index = rng.choice(DEFINED)
        type1 = port != up
        request = cfg_request(False, type1, 0x0010, rng.randrange(256), sec_bus if type1 else 0,
                              port if type1 else 0, 0, 4 * index)
        bench.np_queue[up].append((1, 0, request))
        expected.append((request, port, index))
    await bench.wait_out(up, start_count + len(expected), limit=2000)
    for n, (request, port, index) in enumerate(expected):
        tlp = bench.out[up][start_count + n]
        check_completion(bench, request, tlp, bench.bridge_id(port), 0,
                         bench.models[port].read(index), f"queued read {n}")
    dut._log.info("60 queued reads completed in order under backpressure")

    # The inter-switch port is a downstream port type
    await read_check(bench, inter_switch, 16, "inter-switch port type")


@cocotb.test()
async def request_latency(dut):
    """Cycles from a request at the head of an idle queue to its completion on the output."""
    bench = await start(dut, seed=9, upstream=0)
    from cfg_bench import cfg_request
    request = cfg_request(False, False, 0x0001, 0x11, 0, 0, 0, 0)
    bench.np_queue[0].append((1, 0, request))
    head = None
    for cycle in range(40):
        await ReadOnly()
        if head is None and int(dut.i_np_valid.value) & 1:
            head = cycle
        if int(dut.o_tlp_valid.value) & 1:
            latency = cycle - head
            break
        await RisingEdge(dut.i_clk)
    else:
        raise AssertionError("no completion within 40 cycles")
    dut._log.info("completion presented %d cycles after the request reached the head", latency)
    assert latency == 5, f"latency {latency}, the unit specification gives 5"
