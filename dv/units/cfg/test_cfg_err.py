"""UR completions, error reporting, terminated messages and resets of the virtual bridges."""
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cfg_bench import (CLS_CPL, CLS_NP, CLS_P, ERR_MALFORMED, ERR_OVERFLOW, ERR_POISONED, ERR_UNEXP_CPL,
                       ERR_UR, IDX_BRIDGE_CTL, IDX_BUS, IDX_COMMAND, IDX_DEV_CAP, IDX_DEV_CTL,
                       IDX_LINK_CTL, IDX_SEC_STATUS, NUM_PORTS, ROLE_DOWN, ROLE_ISW, ROLE_UP,
                       cell_of, completion_for, dwords_of, message, start, swap32)
from test_cfg import check_completion, enumerate_switch, read_check, write

CODE = {"cor": 0x30, "nonfatal": 0x31, "fatal": 0x33}
LAST = NUM_PORTS - 1


def random_request(rng):
    """A random non-posted request header as a cell."""
    kind = rng.randrange(5)
    rid, tag = rng.getrandbits(16), rng.getrandbits(8)
    tc, attr = rng.randrange(8), rng.randrange(4)
    length = rng.choice([1, 1, 2, 3, 16, 64, 0])
    first_be = rng.randrange(16) if length == 1 else rng.randrange(1, 16)
    last_be = 0 if length == 1 else rng.randrange(1, 16)
    address = rng.getrandbits(32) & ~3
    if kind == 0:
        fmt, tlp_type = 0b000, 0b00000
    elif kind == 1:
        fmt, tlp_type = 0b001, 0b00000
    elif kind == 2:
        fmt, tlp_type, length, first_be, last_be = 0b000, 0b00010, 1, rng.randrange(16), 0
    elif kind == 3:
        fmt, tlp_type, length, first_be, last_be = 0b000, 0b00101, 1, 0xF, 0
    else:
        fmt, tlp_type, length, first_be, last_be = 0b011, 0b01100, 2, 0xF, 0xF
    dw0 = (fmt << 29) | (tlp_type << 24) | (tc << 20) | (attr << 12) | length
    dw0 |= rng.getrandbits(1) << 23 | rng.getrandbits(1) << 19 | rng.getrandbits(1) << 18
    dw1 = (rid << 16) | (tag << 8) | (last_be << 4) | first_be
    if fmt & 1:
        return cell_of([dw0, dw1, rng.getrandbits(32), address])
    return cell_of([dw0, dw1, address, rng.getrandbits(32)])


def posted_header(rng, tlp_type=None):
    if tlp_type is None or tlp_type == 0:
        return cell_of([(0b011 << 29) | 1, rng.getrandbits(32), rng.getrandbits(32), 0])
    return cell_of([(0b001 << 29) | (tlp_type << 24), rng.getrandbits(32), 0, 0])


@cocotb.test()
async def ur_completions(dut):
    """UR-marked requests and link-down discards complete with UR, in order per queue."""
    bench = await start(dut, seed=11, upstream=2)
    rng = bench.rng
    await enumerate_switch(bench)
    for port in range(NUM_PORTS):
        bench.ready_chance[port] = 0.5
    base = [len(bench.out[p]) for p in range(NUM_PORTS)]
    expected = [[] for _ in range(NUM_PORTS)]
    for _ in range(400):
        port = rng.randrange(NUM_PORTS)
        request = random_request(rng)
        choice = rng.randrange(10)
        if choice < 5:
            bench.np_queue[port].append((CLS_NP, 1, request))
            expected[port].append(completion_for(request, bench.bridge_id(port), 1))
        elif choice < 9:
            source = rng.randrange(NUM_PORTS)
            bench.ur_queue[port].append((source, request))
            expected[source].append(completion_for(request, bench.bridge_id(port), 1))
        else:
            bench.np_queue[port].append((CLS_CPL, 0, request))
    for port in range(NUM_PORTS):
        await bench.wait_out(port, base[port] + len(expected[port]), limit=4000)
    await bench.idle(50)
    for port in range(NUM_PORTS):
        got = [dwords_of(cell, dwords) for cls, dwords, cell in list(bench.out[port])[base[port]:]]
        assert all(cls == CLS_CPL for cls, _, _ in list(bench.out[port])[base[port]:])
        assert sorted(got) == sorted(expected[port]), f"port {port} completions differ"
    dut._log.info("400 UR cases completed on %d ports", NUM_PORTS)

    # A single queue keeps its order
    for n in range(20):
        request = random_request(rng)
        bench.np_queue[LAST].append((CLS_NP, 1, request))
        expected[LAST].append(completion_for(request, bench.bridge_id(LAST), 1))
    start_count = len(bench.out[LAST])
    await bench.wait_out(LAST, start_count + 20, limit=2000)
    got = [dwords_of(cell, dwords) for _, dwords, cell in list(bench.out[LAST])[start_count:]]
    assert got == expected[LAST][-20:], "completions of one queue out of order"
    dut._log.info("order of one queue kept")


class ErrorModel:
    """Status and message rules for errors found on the bridges."""

    def __init__(self, bench):
        self.bench = bench

    def apply(self, port, kind, header):
        bench = self.bench
        models = bench.models
        up = bench.upstream
        model = models[port]
        dw0 = header & 0xFFFFFFFF
        fmt, tlp_type = dw0 >> 29, (dw0 >> 24) & 0x1F
        posted = (tlp_type >> 3) == 0b10 or (tlp_type == 0 and bool(fmt & 0b010))
        control = model.field(IDX_DEV_CTL, 0, 4)
        serr = model.field(IDX_COMMAND, 8, 1)
        fatal = kind in (ERR_MALFORMED, ERR_OVERFLOW)
        nonfatal = kind == ERR_UR and posted
        advisory = (kind == ERR_UR and not posted) or kind in (ERR_UNEXP_CPL, ERR_POISONED)
        status = (advisory << 0) | ((advisory or nonfatal) << 1) | (fatal << 2) | ((kind == ERR_UR) << 3)
        model.set_bits(IDX_DEV_CTL, status << 16)
        if kind == ERR_POISONED:
            model.set_bits(IDX_COMMAND if port == up else IDX_SEC_STATUS, 1 << 31)
        own = {"cor": bool(advisory and control & 1),
               "nonfatal": bool(nonfatal and control >> 3 & 1 and (control >> 1 & 1 or serr)),
               "fatal": bool(fatal and (control >> 2 & 1 or serr))}
        if (own["nonfatal"] or own["fatal"]) and serr:
            model.set_bits(IDX_COMMAND, 1 << 30)
        up_model = models[up]
        pass_cor = up_model.field(IDX_BRIDGE_CTL, 17, 1)
        pass_unc = pass_cor and up_model.field(IDX_COMMAND, 8, 1)
        if port != up and (own["nonfatal"] or own["fatal"]):
            up_model.set_bits(IDX_SEC_STATUS, 1 << 30)
        messages = []
        for severity, sent in own.items():
            allowed = port == up or (pass_cor if severity == "cor" else pass_unc)
            if sent and allowed:
                messages.append([0x30000000, (bench.bridge_id(port) << 16) | CODE[severity], 0, 0])
        return messages


async def inject(bench, errors):
    """Present one cycle of errors: a list of (port, segment, kind, header)."""
    bench.errors.append(errors)
    await bench.idle(3)


def posted_out(bench, port, since):
    return [dwords_of(cell, dwords) for cls, dwords, cell in list(bench.out[port])[since:]
            if cls == CLS_P]


@cocotb.test()
async def error_reporting(dut):
    """Errors set status bits and send error messages under the enables."""
    bench = await start(dut, seed=13, upstream=1)
    rng = bench.rng
    await enumerate_switch(bench)
    model = ErrorModel(bench)
    up = bench.upstream
    kinds = [ERR_MALFORMED, ERR_OVERFLOW, ERR_UR, ERR_UNEXP_CPL, ERR_POISONED]
    for step in range(120):
        # Program random enables on the bridge and on the upstream bridge
        port = rng.randrange(NUM_PORTS)
        for target in {port, up}:
            await write(bench, target, IDX_DEV_CTL, rng.randrange(16), 0x1)
            await write(bench, target, IDX_COMMAND, 0x6 | (rng.randrange(2) << 8), 0x3)
            await write(bench, target, IDX_BRIDGE_CTL, rng.randrange(2) << 17, 0x4)
        kind = rng.choice(kinds)
        if kind == ERR_UR:
            header = posted_header(rng, rng.choice([0, 0b10000])) if rng.randrange(2) \
                else random_request(rng)
        else:
            header = random_request(rng)
        header &= (1 << 128) - 1
        since = len(bench.out[up])
        log_since = len(bench.log)
        expected = model.apply(port, kind, header)
        await inject(bench, [(port, rng.randrange(2), kind, header)])
        await bench.idle(12)
        got = posted_out(bench, up, since)
        assert got == expected, f"step {step}: port {port} kind {kind} messages {got}, expected {expected}"
        assert list(bench.log)[log_since:] == [(port, kind, header)], f"step {step}: log entry"
        for target in {port, up}:
            for index in (IDX_COMMAND, IDX_SEC_STATUS, IDX_DEV_CTL):
                await read_check(bench, target, index, f"step {step}")

        # Clear the status bits again with writes of 1
        for target in {port, up}:
            await write(bench, target, IDX_COMMAND, 0xC0000000 | 0x6, 0xC | 0x1)
            await write(bench, target, IDX_SEC_STATUS, 0xC0000000, 0xC)
            await write(bench, target, IDX_DEV_CTL, 0x000F0000, 0x4)
        if step % 30 == 29:
            dut._log.info("%d error cases checked", step + 1)

    # Errors on every port and segment in one cycle are all logged
    entries = []
    for port in range(NUM_PORTS):
        for segment in range(2):
            entries.append((port, segment, ERR_POISONED, random_request(rng)))
    log_since = len(bench.log)
    await inject(bench, entries)
    await bench.idle(2 * NUM_PORTS + 10)
    got = sorted(list(bench.log)[log_since:])
    assert got == sorted((p, k, h) for p, _, k, h in entries), "burst of errors not logged"
    dut._log.info("a burst of %d errors was logged in full", len(entries))

    # Errors on every port and segment in four cycles in a row are each logged or counted lost
    bursts = []
    for _ in range(4):
        bursts.append([(port, segment, ERR_POISONED, random_request(rng))
                       for port in range(NUM_PORTS) for segment in range(2)])
    log_since = len(bench.log)
    lost_since = bench.log_lost
    bench.errors.extend(bursts)
    await bench.idle(4 * NUM_PORTS + 20)
    got = list(bench.log)[log_since:]
    lost = bench.log_lost - lost_since
    sent = [(p, k, h) for burst in bursts for p, _, k, h in burst]
    dut._log.info("four bursts of %d errors: %d logged, %d counted lost", len(bursts[0]), len(got), lost)
    assert len(got) + lost == len(sent), "an error was neither logged nor counted"
    assert len(set(got)) == len(got) and set(got) <= set(sent), "a logged entry was not sent or doubled"
    assert len(got) >= len(bursts[0]) + 2 * 3, "fewer entries logged than the two lanes drain"


@cocotb.test()
async def terminated_messages(dut):
    """PME_TO_Ack left alone, slot power capture, congestion notices and dropped messages."""
    bench = await start(dut, seed=17, upstream=0,
                        roles=[ROLE_UP] + [ROLE_ISW if p == LAST else ROLE_DOWN for p in range(1, NUM_PORTS)])
    rng = bench.rng
    await enumerate_switch(bench)
    up = bench.upstream

    # Consume PME_TO_Ack without an answer, since the upstream egress gathers them
    for down_port in (1, LAST - 1):
        bench.link_up[down_port] = 0
    bench.drive_static()
    outputs = [len(bench.out[p]) for p in range(NUM_PORTS)]
    order = list(range(NUM_PORTS))
    rng.shuffle(order)
    for port in order:
        bench.p_queue[port].append((CLS_P, message(0x1B, rid=0x0200 + port, routing=0b101)))
        await bench.idle(8)
    await bench.idle(30)
    assert [len(bench.out[p]) for p in range(NUM_PORTS)] == outputs, "a PME_TO_Ack made output"
    dut._log.info("PME_TO_Ack from all %d ports consumed without output", NUM_PORTS)
    bench.link_up = [1] * NUM_PORTS
    bench.drive_static()

    # Capture Set_Slot_Power_Limit on the upstream port only
    value, scale = 0xA5, 2
    payload = (value << 24) | (scale << 16)
    bench.p_queue[LAST].append((CLS_P, message(0x50, data=(0x11 << 24) | (1 << 16))))
    bench.p_queue[up].append((CLS_P, message(0x50, data=payload)))
    await bench.idle(10)
    bench.models[up].set_bits(IDX_DEV_CAP, (value << 18) | (scale << 26))
    await read_check(bench, up, IDX_DEV_CAP, "slot power")
    await read_check(bench, LAST, IDX_DEV_CAP, "slot power on a downstream port")
    dut._log.info("slot power limit captured")

    # Pass Type 1 vendor-defined messages to the congestion unit and drop the rest
    notices_since = len(bench.notices)
    outputs = [len(bench.out[p]) for p in range(NUM_PORTS)]
    expected = []
    for _ in range(40):
        port = rng.randrange(NUM_PORTS)
        code = rng.choice([0x7F, 0x7F, 0x7E, 0x18, 0x20, 0x19])
        cell = message(code, rid=rng.getrandbits(16), routing=rng.choice([0b010, 0b100]),
                       data=rng.getrandbits(32), dw2=rng.getrandbits(32), dw3=rng.getrandbits(32))
        cell |= rng.getrandbits(96) << 160
        if rng.randrange(8) == 0:
            bench.p_queue[port].append((CLS_CPL, cell))
        else:
            bench.p_queue[port].append((CLS_P, cell))
            if code == 0x7F:
                expected.append((port, cell))
    await bench.idle(120)
    got = list(bench.notices)[notices_since:]
    assert sorted(got) == sorted(expected), f"{len(got)} notices, expected {len(expected)}"
    assert [len(bench.out[p]) for p in range(NUM_PORTS)] == outputs, "a consumed message made output"
    dut._log.info("%d notices passed on, other messages dropped", len(expected))


@cocotb.test()
async def resets_and_link_control(dut):
    """Hot reset during core reset and Secondary Bus Reset, Link Disable, reset in mid-traffic."""
    roles = [ROLE_DOWN] * NUM_PORTS
    roles[LAST - 1] = ROLE_UP
    roles[0] = ROLE_ISW
    bench = await start(dut, seed=19, upstream=LAST - 1, roles=roles)
    up = bench.upstream
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 0 and int(dut.o_link_disable.value) == 0
    await RisingEdge(dut.i_clk)

    # Every port but the upstream one is in hot reset while the core is
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await ReadOnly()
    expected = ((1 << NUM_PORTS) - 1) & ~(1 << up)
    assert int(dut.o_hot_reset.value) == expected, "hot reset not driven from the core reset"
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for model in bench.models:
        model.reset()
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 0
    await RisingEdge(dut.i_clk)
    dut._log.info("hot reset follows the core reset")

    await enumerate_switch(bench)

    # Secondary Bus Reset of a downstream bridge resets its own link
    await write(bench, 1, IDX_BRIDGE_CTL, 1 << 22)
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 1 << 1, "SBR of bridge 1"
    await RisingEdge(dut.i_clk)
    await write(bench, 1, IDX_BRIDGE_CTL, 0)
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 0
    await RisingEdge(dut.i_clk)

    # Link Disable drives the port and is read-only on the upstream bridge
    await write(bench, LAST, IDX_LINK_CTL, 1 << 4)
    await write(bench, up, IDX_LINK_CTL, 1 << 4)
    await read_check(bench, LAST, IDX_LINK_CTL, "link disable")
    await read_check(bench, up, IDX_LINK_CTL, "link disable upstream")
    await ReadOnly()
    assert int(dut.o_link_disable.value) == 1 << LAST
    await RisingEdge(dut.i_clk)
    dut._log.info("secondary bus reset and link disable drive their ports")

    # Secondary Bus Reset of the upstream bridge resets every link and bridge below it
    await write(bench, up, IDX_BRIDGE_CTL, 1 << 22)
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == expected, "SBR of the upstream bridge"
    assert int(dut.o_link_disable.value) == 0, "link disable kept through the reset"
    await RisingEdge(dut.i_clk)
    await write(bench, up, IDX_BRIDGE_CTL, 0)
    for port in range(NUM_PORTS):
        if port != up:
            bench.models[port].reset()
    for port in (0, 1, LAST):
        await read_check(bench, port, IDX_BUS, "bridge below after SBR")
    await read_check(bench, up, IDX_BUS, "upstream bridge after its own SBR")
    dut._log.info("upstream secondary bus reset clears the bridges below")

    # Reset the core with requests queued and in flight
    rng = bench.rng
    for port in range(NUM_PORTS):
        bench.ready_chance[port] = 0.5
        for _ in range(5):
            bench.np_queue[port].append((CLS_NP, 1, random_request(rng)))
            bench.ur_queue[port].append((rng.randrange(NUM_PORTS), random_request(rng)))
    await bench.idle(7)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    for _ in range(3):
        await ReadOnly()
        assert int(dut.o_tlp_valid.value) == 0, "TLP presented during core reset"
        assert int(dut.o_local_np_pop.value) == 0 and int(dut.o_ur_ready.value) == 0, \
            "queue popped during core reset"
        await FallingEdge(dut.i_clk)
    for port in range(NUM_PORTS):
        bench.np_queue[port].clear()
        bench.ur_queue[port].clear()
        bench.ready_chance[port] = 1.0
    bench.held = [None] * NUM_PORTS
    for model in bench.models:
        model.reset()
    bench.capture = (0, 0)
    counts = [len(bench.out[p]) for p in range(NUM_PORTS)]

    # A configuration read in the first cycle after the reset
    request, tlp = None, None
    from cfg_bench import cfg_request
    request = cfg_request(False, False, 0x0001, 0x42, 0, 0, 0, 4 * IDX_COMMAND)
    bench.np_queue[up].append((CLS_NP, 0, request))
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await bench.wait_out(up, counts[up] + 1)
    tlp = bench.out[up][counts[up]]
    check_completion(bench, request, tlp, bench.bridge_id(up), 0, bench.models[up].read(1),
                     "first read after reset")
    await bench.idle(30)
    assert [len(bench.out[p]) for p in range(NUM_PORTS)] == \
        [c + (1 if p == up else 0) for p, c in enumerate(counts)], "work from before the reset came out"
    dut._log.info("core reset in mid-traffic and an access in the first cycle after it")


@cocotb.test()
async def msi_generation(dut):
    """Switch events raise MSI on the upstream bridge and link changes on the bridges below."""
    bench = await start(dut, seed=23, upstream=1)
    await enumerate_switch(bench)
    up = bench.upstream

    async def pulse_event():
        await FallingEdge(dut.i_clk)
        dut.i_event_msi.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_event_msi.value = 0

    def msi(port, address, data):
        rid = bench.bridge_id(port)
        if address >> 32:
            return [0x60000001, (rid << 16) | 0xF, address >> 32, address & 0xFFFFFFFF,
                    swap32(data)]
        return [0x40000001, (rid << 16) | 0xF, address, swap32(data)]

    # A switch event with MSI off sends nothing
    since = len(bench.out[up])
    await pulse_event()
    await bench.idle(10)
    assert posted_out(bench, up, since) == [], "MSI sent while disabled"

    # Enable MSI on the upstream bridge with a 32-bit and then a 64-bit address
    await write(bench, up, 33, 0xFEE00010)
    await write(bench, up, 35, 0x4321)
    await write(bench, up, 32, 1 << 16)
    await pulse_event()
    await bench.idle(10)
    assert posted_out(bench, up, since) == [msi(up, 0xFEE00010, 0x4321)], "32-bit MSI"
    await write(bench, up, 34, 0x00000002)
    since = len(bench.out[up])
    await pulse_event()
    await bench.idle(10)
    assert posted_out(bench, up, since) == [msi(up, 0x2FEE00010, 0x4321)], "64-bit MSI"
    dut._log.info("switch event MSI sent with 32-bit and 64-bit addresses")

    # Link changes raise MSI on the downstream bridge that has it enabled
    await write(bench, LAST, 33, 0xFEE01000)
    await write(bench, LAST, 35, 0x0099)
    await write(bench, LAST, 32, 1 << 16)
    since = len(bench.out[up])
    for port in (LAST, 2):
        bench.link_up[port] = 0
    bench.drive_static()
    await bench.idle(10)
    bench.link_up[LAST] = 1
    bench.drive_static()
    await bench.idle(10)
    expected = [msi(LAST, 0xFEE01000, 0x0099)] * 2
    assert posted_out(bench, up, since) == expected, "link change MSI"
    bench.link_up = [1] * NUM_PORTS
    bench.drive_static()
    await bench.idle(10)

    # No MSI without Bus Master Enable
    await write(bench, up, IDX_COMMAND, 0x2)
    since = len(bench.out[up])
    await pulse_event()
    await bench.idle(10)
    assert posted_out(bench, up, since) == [], "MSI sent without Bus Master Enable"
    dut._log.info("link change MSI and enable rules checked")


def cell_from_tlp(tlp):
    """Cell of a cocotbext-pcie TLP: dword n of the wire bytes, first byte in bits 31:24."""
    data = bytes(tlp.pack())
    words = [int.from_bytes(data[4 * n:4 * n + 4], "big") for n in range(len(data) // 4)]
    return cell_of(words)


def tlp_from_output(output):
    from cocotbext.pcie.core.tlp import Tlp
    _, dwords, cell = output
    data = b"".join(word.to_bytes(4, "big") for word in dwords_of(cell, dwords))
    return Tlp.unpack(data)


@cocotb.test()
async def library_encodings(dut):
    """Requests built and completions parsed by cocotbext-pcie's TLP classes."""
    from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
    from cocotbext.pcie.core.utils import PcieId

    bench = await start(dut, seed=29, upstream=0)
    rng = bench.rng
    await enumerate_switch(bench)
    sec_bus = bench.models[0].field(IDX_BUS, 8, 8)

    # Configuration reads of random registers of random bridges
    for step in range(40):
        port = rng.randrange(NUM_PORTS)
        index = rng.choice([0, 1, 2, 3, 6, 8, 9, 16, 17, 19, 32])
        request = Tlp()
        request.fmt_type = TlpType.CFG_READ_1 if port else TlpType.CFG_READ_0
        request.requester_id = PcieId(0, 0, 0)
        request.completer_id = PcieId(sec_bus if port else 0, port, 0)
        request.tag = rng.randrange(1024)
        request.tc = rng.randrange(8)
        request.length = 1
        request.first_be = 0xF
        request.address = 4 * index
        start_count = len(bench.out[0])
        bench.np_queue[0].append((CLS_NP, 0, cell_from_tlp(request)))
        await bench.wait_out(0, start_count + 1)
        completion = tlp_from_output(bench.out[0][start_count])
        expected = Tlp.create_completion_data_for_tlp(request, PcieId.from_int(bench.bridge_id(port)))
        assert completion.fmt_type == TlpType.CPL_DATA, f"step {step}: {completion!r}"
        assert completion.status == CplStatus.SC and completion.byte_count == 4
        assert completion.completer_id == expected.completer_id, f"step {step}: completer"
        assert completion.requester_id == expected.requester_id and completion.tag == expected.tag
        assert completion.tc == expected.tc and completion.lower_address == 0
        assert int.from_bytes(completion.data, "little") == bench.models[port].read(index), \
            f"step {step}: bridge {port} dword {index} data"
    dut._log.info("40 configuration reads parsed by the TLP classes")

    # UR completions of memory reads with every byte enable pattern the library makes
    for step in range(60):
        port = rng.randrange(NUM_PORTS)
        request = Tlp()
        request.fmt_type = rng.choice([TlpType.MEM_READ, TlpType.MEM_READ_64])
        request.requester_id = PcieId(rng.randrange(256), rng.randrange(32), rng.randrange(8))
        request.tag = rng.randrange(1024)
        address = rng.getrandbits(32 if request.fmt_type == TlpType.MEM_READ else 40)
        request.set_addr_be(address, rng.randrange(1, 600))
        start_count = len(bench.out[port])
        bench.np_queue[port].append((CLS_NP, 1, cell_from_tlp(request)))
        await bench.wait_out(port, start_count + 1)
        completion = tlp_from_output(bench.out[port][start_count])
        assert completion.fmt_type == TlpType.CPL and completion.status == CplStatus.UR
        assert completion.completer_id == PcieId.from_int(bench.bridge_id(port))
        assert completion.requester_id == request.requester_id and completion.tag == request.tag
        assert completion.byte_count == request.get_be_byte_count(), \
            f"step {step}: byte count {completion.byte_count}, expected {request.get_be_byte_count()}"
        lower = (request.address & 0x7C) + request.get_first_be_offset()
        assert completion.lower_address == lower, f"step {step}: lower address"
    dut._log.info("60 UR completions of memory reads parsed by the TLP classes")
