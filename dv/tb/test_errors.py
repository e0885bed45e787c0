# Error handling

import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model import tlp as T
from tb import regs as R
from tb import harness as H
from tb.harness import Harness
from tb.controller import value_of

KIND_MALFORMED = R.reg("ERR_MALFORMED")
KIND_OVERFLOW = R.reg("ERR_OVERFLOW")
KIND_UR = R.reg("ERR_UR")
KIND_UNEXPECTED_CPL = R.reg("ERR_UNEXP_CPL")
KIND_POISONED = R.reg("ERR_POISONED")
TC_VC_HIGH_ON_VC1 = 0xF0
UNCLAIMED_ADDRESS = 0x1000_0000


async def error_log(h):
    """Pop every error log entry as (port, kind, header dword 0)."""
    entries = []
    count = await h.reg_read(H.REG_ERRLOG_COUNT)
    for _ in range(count):
        info = await h.reg_read(H.REG_ERRLOG_INFO)
        hdr0 = await h.reg_read(R.reg("ERRLOG_HDR", 0))
        await h.reg_read(H.REG_ERRLOG_HDR3)
        entries.append((R.field(info, "ERRLOG_INFO_PORT"), R.field(info, "ERRLOG_INFO_KIND"), hdr0))
    return entries


async def expect_logged(h, port, kind, name):
    await h.cycles(40)
    entries = await error_log(h)
    match = [e for e in entries if e[0] == port and e[1] == kind]
    h.check(len(match) == 1, f"{name}: error log holds {entries}, expected one kind {kind} on port {port}")
    h.log.info("%s: logged on port %d as kind %d", name, port, kind)


async def configured(dut):
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    await error_log(h)
    return h


def background(h, count=40):
    first, second = h.downstream(0), h.downstream(1)
    for i in range(count):
        h.write(first, second, 0x40 * i, 64, tag=i)
        h.write(second, first, 0x40 * i, 64, tag=i)


@cocotb.test()
async def test_malformed(dut):
    """Malformed TLPs are dropped, logged and their credits returned, while other ports run on."""
    h = await configured(dut)
    port = h.downstream(-1)
    good = T.mem_write(h.address_of(0, 0x100), bytes(64), h.port_id(port), tag=1)
    cases = {
        "reserved type": struct.pack(">L", 0x03 << 24 | 0) + good[4:12],
        "TLP prefix": struct.pack(">L", 0x4 << 29 | 0x10 << 24) + good[4:16],
        "configuration length": bytes([0x05, 0, 0, 2]) + T.cfg_request(False, True, 0x1100, 0, h.port_id(port))[4:],
        "payload over Max_Payload_Size": good[:2] + b"\x00\x80" + good[4:12] + bytes(512),
        "length differs from dwords": good[:-8],
        "overlong": good + bytes(400),
    }
    for name, raw in cases.items():
        background(h, 10)
        h.controllers[port].send(raw)
        await expect_logged(h, port, KIND_MALFORMED, name)

    # INTx arriving on the upstream port
    h.controllers[0].send(T.intx(True, 0, H.HOST_RID))
    await expect_logged(h, 0, KIND_MALFORMED, "INTx on the upstream port")

    # A TLP without its end, followed by a good one
    h.controllers[port].send(good, drop_end=True)
    h.write(port, 0, 0x200, 64, tag=2)
    await expect_logged(h, port, KIND_MALFORMED, "missing end")

    # Credits came back: a long stream still passes
    for i in range(100):
        h.write(port, 0, 0x40 * i, 128, tag=i % 256)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_receiver_overflow(dut):
    """A TLP beyond the advertised credits is dropped and logged as overflow."""
    h = Harness(dut)
    port, target = h.downstream(3), h.downstream(8)
    h.controllers[target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    raw = T.mem_write(h.address_of(target, 0xF000), bytes(256), h.port_id(port), tag=0xEE)
    await h.overflow(port, target, raw)
    await expect_logged(h, port, KIND_OVERFLOW, "receiver overflow")
    h.controllers[target].set_hold(("ph", "pd"), False)
    await h.wait_idle(limit=100000)
    h.finish()


@cocotb.test()
async def test_unsupported_requests(dut):
    """Requests without a route get UR completions or are dropped, and are logged."""
    h = await configured(dut)
    outside = 0x9000_0000_0000
    # Non-posted with no route: UR completion to the requester
    cpl = await h.nonposted(0, T.mem_read(0x4000_0000 + 0x0100_0000 * 0 + 0x10, 4, H.HOST_RID, tag=0x21))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "read with no route got no UR completion")
    await expect_logged(h, 0, KIND_UR, "read with no route")

    # Posted with no route: dropped
    port = h.downstream(0)
    h.controllers[port].send(T.mem_write(h.window(port) + 0x40, bytes(16), h.port_id(port), tag=3))
    await expect_logged(h, port, KIND_UR, "write to the own window")

    # I/O request
    cpl = await h.nonposted(0, T.io_read(0x1000, H.HOST_RID, tag=0x22))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "I/O read got no UR completion")
    await expect_logged(h, 0, KIND_UR, "I/O request")

    # Configuration request on a downstream port
    port = h.downstream(1)
    cpl = await h.nonposted(port, T.cfg_request(False, False, 0x0100, 0, h.port_id(port), tag=0x23))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "configuration read on a downstream port got no UR")
    await expect_logged(h, port, KIND_UR, "configuration request on a downstream port")

    # Forwarding disabled by a cleared Bus Master Enable
    port = h.downstream(2)
    bridge = H.INTERNAL_BUS << 8 | port << 3
    await h.cfg_write(bridge, 0x04, 0x0002)
    cpl = await h.nonposted(port, T.mem_read(H.HOST_MEMORY, 4, h.port_id(port), tag=0x24))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "read with Bus Master Enable clear got no UR")
    await expect_logged(h, port, KIND_UR, "bus master disabled")
    await h.cfg_write(bridge, 0x04, 0x0006)

    # Completion with no route
    port = h.downstream(-1)
    h.controllers[port].send(T.completion(0x0500, h.port_id(port), 0x25, bytes(16)))
    await expect_logged(h, port, KIND_UNEXPECTED_CPL, "completion with no route")

    # Type 1 vendor message with local routing: dropped silently
    port = h.downstream(0)
    h.controllers[port].send(T.message(T.MSG_VENDOR_1, T.ROUTE_LOCAL, h.port_id(port), vendor_id=0x1AB4))
    await h.cycles(60)
    entries = await error_log(h)
    h.check(not entries, f"vendor message with local routing was logged: {entries}")

    # Posted request with address outside every window from a downstream port goes upstream
    h.write(h.downstream(1), 0, 0x80, 32, tag=0x26)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_gathered_from_root(dut):
    """A message with gathered routing from the root is unsupported, dropped and logged."""
    h = await configured(dut)
    up = h.model.upstream
    h.controllers[up].send(T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, H.HOST_RID, tag=0x31))
    await expect_logged(h, up, KIND_UR, "gathered message from the root")
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_completion_to_missing_bridge_function(dut):
    """A completion to function 1 of a downstream bridge has no route and is logged as unexpected."""
    h = await configured(dut)
    port, other = h.downstream(0), h.downstream(1)
    target = H.INTERNAL_BUS << 8 | other << 3 | 1
    h.controllers[port].send(T.completion(target, h.port_id(port), 0x32, bytes(4)))
    await expect_logged(h, port, KIND_UNEXPECTED_CPL, "completion to function 1 of a downstream bridge")
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_poisoned(dut):
    """A poisoned TLP is forwarded unchanged and logged."""
    h = await configured(dut)
    raw = T.mem_write(h.address_of(h.downstream(-1), 0x300), bytes(range(64)), H.HOST_RID, tag=0x31, ep=True)
    h.controllers[0].send(raw)
    await h.wait_idle()
    await expect_logged(h, 0, KIND_POISONED, "poisoned write")
    h.finish()


@cocotb.test()
async def test_error_log_overflow(dut):
    """Errors past sixteen entries are counted as overflow and raise the event."""
    h = await configured(dut)
    port = h.downstream(0)
    for i in range(20):
        h.controllers[port].send(T.mem_write(h.window(port) + 0x40 * i, bytes(16), h.port_id(port), tag=i))

    # Wait until the log stops changing
    count = -1
    for _ in range(20):
        await h.cycles(100)
        previous, count = count, await h.reg_read(H.REG_ERRLOG_COUNT)
        if count == previous:
            break
    overflow = await h.reg_read(R.reg("ERRLOG_OVERFLOW"))
    status = await h.reg_read(H.REG_EVENT_STATUS)
    h.log.info("error log: %d held, %d lost, events %#x", count, overflow, status)
    h.check(count == 16 and overflow == 4, f"log holds {count} and lost {overflow}, expected 16 and 4")
    h.check(status >> 6 & 1 and status >> 5 & 1, "ERROR_LOGGED or LOG_OVERFLOW not set")
    await h.reg_write(H.REG_ERRLOG_CTRL, 0x2)
    h.check(await h.reg_read(R.reg("ERRLOG_OVERFLOW")) == 0, "CLEAR_OVERFLOW did not clear the count")
    await error_log(h)
    h.finish()


async def pop_entries(h):
    """Pop every error log entry as (port, kind, [four header dwords])."""
    entries = []
    count = await h.reg_read(H.REG_ERRLOG_COUNT)
    for _ in range(count):
        info = await h.reg_read(H.REG_ERRLOG_INFO)
        header = [await h.reg_read(R.reg("ERRLOG_HDR", n)) for n in range(4)]
        h.check(info & R.reg("ERRLOG_INFO_VALID_MASK"), f"entry {info:#x} without VALID while the count was {count}")
        entries.append((R.field(info, "ERRLOG_INFO_PORT"), R.field(info, "ERRLOG_INFO_KIND"), header))
    return entries


def header_dwords(raw):
    """The header dwords of a TLP as the base specification draws them."""
    size = 16 if raw[0] & 0x20 else 12
    return [struct.unpack_from(">L", raw, 4 * n)[0] for n in range(size // 4)]


def matches(entry, port, kind, raw):
    dwords = header_dwords(raw)
    return entry[0] == port and entry[1] == kind and entry[2][:len(dwords)] == dwords


@cocotb.test()
async def test_error_log_entries(dut):
    """Every error kind is logged with its port, kind and header dwords."""
    h = Harness(dut)
    port, target = h.pick_ports(3, 8)
    h.controllers[target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    await pop_entries(h)
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)
    h.backpressure()

    # Four-dword headers where the kind allows, so that every logged dword is a header dword
    good = T.mem_write(h.pref_window(h.downstream(0)) + 0x100, bytes(64), h.port_id(port), tag=0x11)
    cases = [
        ("malformed, length differs from the dwords", port, KIND_MALFORMED, good[:-8]),
        ("unsupported posted write to the own window", port, KIND_UR,
         T.mem_write(h.pref_window(port) + 0x40, bytes(16), h.port_id(port), tag=0x12)),
        ("unsupported read with no route", 0, KIND_UR,
         T.mem_read(0x4000_0010, 4, H.HOST_RID, tag=0x13)),
        ("unexpected completion", port, KIND_UNEXPECTED_CPL,
         T.completion(0x0500, h.port_id(port), 0x14, bytes(16))),
        ("poisoned write", 0, KIND_POISONED,
         T.mem_write(h.pref_window(port) + 0x200, bytes(range(32)), H.HOST_RID, tag=0x15, ep=True)),
    ]
    for name, source, kind, raw in cases:
        h.controllers[source].send(raw)
        await h.wait_idle()
        await h.cycles(20)
        entries = await pop_entries(h)
        h.check(len(entries) == 1 and matches(entries[0], source, kind, raw),
                f"{name}: log holds {entries}, expected port {source} kind {kind} header "
                f"{[hex(d) for d in header_dwords(raw)]}")
        h.log.info("%s: logged on port %d as kind %d with its header", name, source, kind)

    # Receiver overflow, with the target's posted credits held until the port runs out
    raw = T.mem_write(h.pref_window(target) + 0xF000, bytes(256), h.port_id(port), tag=0xEE)
    await h.overflow(port, target, raw)
    await h.cycles(60)
    entries = await pop_entries(h)
    h.check(len(entries) == 1 and matches(entries[0], port, KIND_OVERFLOW, raw),
            f"receiver overflow: log holds {entries}")
    h.log.info("receiver overflow: logged on port %d with its header", port)
    h.controllers[target].set_hold(("ph", "pd"), False)
    await h.wait_idle(limit=100000)
    status = await h.reg_read(H.REG_EVENT_STATUS)
    h.check(status & R.reg("EVENT_ERROR_LOGGED_MASK"), "ERROR_LOGGED not set")
    h.check(not status & R.reg("EVENT_LOG_OVERFLOW_MASK"), "LOG_OVERFLOW set without an overflow")
    h.finish()


async def errors_everywhere(h, beats):
    """Every port sends two unsupported writes a beat for some beats, all starting in one cycle."""
    h.backpressure(gaps=(0.0,))
    sent = []
    for port in range(h.num_ports):
        for i in range(2 * beats):
            if port == h.model.upstream:
                raw = T.mem_write(0x4000_0000 + 0x40 * i, bytes(16), H.HOST_RID, tag=i)
            else:
                raw = T.mem_write(h.window(port) + 0x40 * i, bytes(16), h.port_id(port), tag=i)
            h.controllers[port].send(raw)
            sent.append((port, raw))
    await h.wait_idle()
    await h.cycles(100)
    held = await h.reg_read(H.REG_ERRLOG_COUNT)
    lost = await h.reg_read(R.reg("ERRLOG_OVERFLOW"))
    status = await h.reg_read(H.REG_EVENT_STATUS)
    entries = await pop_entries(h)
    h.log.info("%d errors in %d beats on every port: %d logged, %d counted as lost", len(sent), beats, held, lost)
    # In one beat every error finds its holding register empty, so the log fills first. Errors in
    # later beats may find it still full and are then counted as lost with room in the log.
    if beats == 1:
        h.check(held == min(len(sent), 16), f"log holds {held} entries, expected {min(len(sent), 16)}")
    else:
        h.check(held <= 16, f"log holds {held} entries, more than 16")
    h.check(held + lost == len(sent), f"{held} logged and {lost} lost of {len(sent)} errors")
    unmatched = list(sent)
    for entry in entries:
        match = next((s for s in unmatched if matches(entry, s[0], KIND_UR, s[1])), None)
        if match is None:
            h.fail(f"logged entry {entry} matches no error sent")
        else:
            unmatched.remove(match)
    h.check(bool(status & R.reg("EVENT_ERROR_LOGGED_MASK")), "ERROR_LOGGED not set")
    overflowed = bool(status & R.reg("EVENT_LOG_OVERFLOW_MASK"))
    h.check(overflowed == (lost > 0), f"LOG_OVERFLOW is {overflowed} with {lost} errors lost")
    await h.reg_write(H.REG_ERRLOG_CTRL, R.reg("ERRLOG_CTRL_CLEAR_OVERFLOW_MASK"))
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)


@cocotb.test()
async def test_error_log_one_beat_every_port(dut):
    """Two errors in one beat on every port at once are all logged or counted as lost."""
    h = await configured(dut)
    await errors_everywhere(h, beats=1)
    h.finish()


@cocotb.test()
async def test_error_log_back_to_back_every_port(dut):
    """Two errors a beat for three beats on every port at once are all logged or counted as lost."""
    h = await configured(dut)
    await errors_everywhere(h, beats=3)
    h.finish()


async def broadcast_burst(h, cycles, items, tag=0):
    """Keep the host sending broadcasts back to back for a number of cycles."""
    host = h.controllers[h.model.upstream]
    end = h.cycle + cycles
    count = 0
    while h.cycle < end:
        while len(host.queue) < 8:
            raw = T.message(T.MSG_VENDOR_0, T.ROUTE_BCAST, H.HOST_RID, tag=(tag + count) % 256,
                            vendor_id=0x1AB4, extra=count)
            items.append(host.send(raw))
            count += 1
        await h.cycles(4)
    return count


@cocotb.test()
async def test_link_down_during_broadcasts(dut):
    """A downstream link falls while broadcasts follow each other: requests to it are refused at the ingress."""
    h = await configured(dut)
    up = h.model.upstream
    port = h.downstream(-1)
    items = []
    burst = cocotb.start_soon(broadcast_burst(h, 1200, items))
    await h.cycles(300)
    h.controllers[port].drop_link()
    fall = h.cycle
    await h.cycles(200)

    # A write and a read to the port whose link is down, between broadcasts
    h.controllers[up].send(T.mem_write(h.window(port) + 0x80, bytes(32), H.HOST_RID, tag=0x61))
    h.controllers[up].send(T.mem_read(h.window(port) + 0x80, 4, H.HOST_RID, tag=0x62))
    h.log.info("link of port %d fell at cycle %d during the broadcasts; write and read to it at cycle %d",
               port, fall, h.cycle)
    await burst
    await h.wait_idle()
    await h.cycles(40)
    entries = await error_log(h)
    refused = [e for e in entries if e[0] == up and e[1] == KIND_UR]
    h.check(len(refused) == 2, f"error log holds {entries}, expected two UR entries on port {up} "
            f"for the write and the read to port {port}, whose link was down")
    h.log.info("%d broadcasts sent, %d UR entries logged on port %d", len(items), len(refused), up)
    h.finish()


@cocotb.test()
async def test_link_up_during_broadcasts(dut):
    """A downstream link comes up while broadcasts follow each other: each one routed after the change reaches it."""
    h = await configured(dut)
    port = h.downstream(-1)
    controller = h.controllers[port]
    controller.drop_link()
    await h.cycles(200)
    before = controller.received_tlps
    items = []

    # The scoreboard gives the port every broadcast whose end is resolved after the rise, and
    # none resolved before it, with one cycle of slack either way
    burst = cocotb.start_soon(broadcast_burst(h, 900, items))
    await h.cycles(300)
    await h.start_links([port])
    rise = controller.rise_cycle
    await burst
    await h.wait_idle()
    after = [i for i in items if i.first_cycle >= rise]
    earlier = [i for i in items if i.first_cycle < rise]
    h.check(len(after) > 0 and len(earlier) > 0, "no broadcast on one side of the rise")
    reached = [i for i in after if any(e.egress == port and e.done for e in i.entries)]
    h.log.info("link of port %d up at cycle %d during the broadcasts: %d sent before the rise and %d after, "
               "%d of those after reached the port, which received %d TLPs", port, rise, len(earlier),
               len(after), len(reached), controller.received_tlps - before)
    h.check(len(reached) == len(after), f"{len(after) - len(reached)} broadcasts that started after the rise "
            f"did not reach port {port}")
    h.finish()


async def presented(h, port, limit=2000):
    """Wait for a beat that the port presents while its partner holds ready low.

    Returns the beat's sop, or None, in the read-only phase of the cycle that shows it.
    """
    controller = h.controllers[port]
    for _ in range(limit):
        await RisingEdge(h.dut.i_clk)
        await ReadOnly()
        if value_of(controller.tx_valid) and not value_of(controller.tx_ready):
            return value_of(controller.tx_sop)
    return None


def ready_at(h, port, cycle, ready, fall=False):
    """Drive the port's i_tx_ready to ready from the given cycle on, and drop its link in it when fall is set."""
    controller = h.controllers[port]

    def hook(now):
        if now != cycle:
            return
        h.cycle_hooks.remove(hook)
        controller.ready_chance = float(ready)
        controller.ready = ready
        controller.tx_ready.value = ready
        if fall:
            controller.drop_link(strict=True)
    h.cycle_hooks.append(hook)


async def tx_counts(h, port):
    return (await h.reg_read(R.stats(port, "TX_TLPS")), await h.reg_read(R.stats(port, "TX_DROPS")))


async def fall_under_presented_beat(h, port, reads, lead=None):
    """Hold a port's ready low until its output register holds the reads, then drop its link with ready high.

    The reads come from the host. With a lead read, the lead fills the output register first and
    is let out by one cycle of ready, so that the reads behind it are packed into the next beat.
    """
    up = h.model.upstream
    controller = h.controllers[port]
    before = await tx_counts(h, port)
    controller.ready_chance = 0.0
    await h.cycles(2)
    if lead is not None:
        h.controllers[up].send(lead)
    waits = [cocotb.start_soon(h.nonposted(up, raw, timeout=800)) for raw in reads]
    sop = await presented(h, port)
    if sop is not None and lead is not None:
        await h.cycles(100)
        ready_at(h, port, h.cycle + 1, 1)
        ready_at(h, port, h.cycle + 2, 0)
        await h.cycles(2)
        sop = await presented(h, port)
    if sop is None:
        h.fail(f"port {port}: no beat presented while ready was held low")
        return
    fall = h.cycle + 1
    ready_at(h, port, fall, 1, fall=True)
    h.log.info("port %d presents a beat with sop %d at cycle %d, its link falls with ready high at cycle %d",
               port, sop, h.cycle, fall)
    h.check(sop == (1 << len(reads)) - 1,
            f"port {port}: the held beat has sop {sop}, expected {len(reads)} reads in it")

    # Check that the beat is not presented in the cycle of the fall
    while True:
        await RisingEdge(h.dut.i_clk)
        await ReadOnly()
        if h.cycle >= fall:
            break
    valid = value_of(controller.tx_valid)
    h.check(not valid, f"port {port}: o_tx_valid high at cycle {fall}, in which i_link_up fell with ready high")

    # Bring the link back 20 cycles later and expect UR from the port's bridge for every read
    await h.cycles(18)
    await h.start_links([port])
    for raw, wait in zip(reads, waits):
        cpl = await wait
        request = T.parse(raw)
        if cpl is None:
            continue
        c = T.parse(cpl)
        h.check(c.cpl_status == 1 and T.completer_of(c) == h.model.bridge_id(port) and c.tc == request.tc,
                f"read tag {request.tag:#x} completed with status {c.cpl_status}, completer "
                f"{T.completer_of(c):04x} and TC {c.tc}, expected UR from bridge {h.model.bridge_id(port):04x} "
                f"and TC {request.tc}")
    await h.cycles(20)
    after = await tx_counts(h, port)
    sent, dropped = ((a - b) % (1 << 32) for a, b in zip(after, before))
    expected_sent = 0 if lead is None else 1
    h.log.info("port %d: TX_TLPS +%d, TX_DROPS +%d", port, sent, dropped)
    h.check(sent == expected_sent and dropped == len(reads),
            f"port {port}: TX_TLPS +{sent} and TX_DROPS +{dropped}, expected +{expected_sent} and +{len(reads)}")


@cocotb.test()
async def test_link_fall_under_presented_beat(dut):
    """A beat presented in the cycle in which i_link_up falls is not taken, with one read and with two in the beat."""
    h = await configured(dut)
    single, pair = h.downstream(0), h.downstream(1)
    reads = [T.mem_read(h.pref_window(single) + 0x40, 4, H.HOST_RID, tag=0x70)]
    await fall_under_presented_beat(h, single, reads)
    lead = T.mem_read(h.pref_window(pair), 4, H.HOST_RID, tag=0x71)
    reads = [T.mem_read(h.pref_window(pair) + 0x40 * (i + 1), 4, H.HOST_RID, tag=0x72 + i) for i in range(2)]
    await fall_under_presented_beat(h, pair, reads, lead=lead)
    await h.wait_idle(limit=1000)
    h.finish()


async def credit_held(h, wait, cycles, what):
    """Check that a completion does not leave for a number of cycles while its VC has no header credit."""
    await h.cycles(cycles)
    h.check(not wait.done(), f"{what} left while the host held VC1 completion header credits at the limit")


async def completed_on_grant(h, wait, request, bridge, what):
    """Give the host's VC1 one more completion header credit and expect the UR completion with its TC."""
    h.controllers[h.model.upstream].grant("cplh", 1, 1)
    cpl = await wait
    if cpl is None:
        return
    c = T.parse(cpl)
    h.check(c.cpl_status == 1 and c.tc == request.tc and T.completer_of(c) == bridge,
            f"{what}: completion with status {c.cpl_status}, TC {c.tc} and completer {T.completer_of(c):04x}, "
            f"expected UR, TC {request.tc} and bridge {bridge:04x}")
    h.log.info("%s: UR completion with TC %d left after one VC1 completion header credit was given", what, c.tc)


@cocotb.test()
async def test_switch_completions_on_their_vc(dut):
    """UR completions of TC 5 requests wait for VC1 completion header credits and are charged to VC1.

    TC 4 to 7 map to VC1. The host advertises infinite credits except VC1 completion headers,
    which it never returns, so their limit moves only when the test gives one. The first request has no route, and the
    second is discarded at a downstream link fall.
    """
    h = Harness(dut)
    up = h.model.upstream
    host = h.controllers[up]
    host.partner_infinite = {t: 3 for t in host.partner_infinite}
    host.partner_infinite["cplh"] = 1
    host.partner_init["cplh"] = 0
    host.set_hold(("cplh",), True)
    await h.start(links=False)
    await h.reg_write(H.REG_TC_VC, TC_VC_HIGH_ON_VC1)
    await h.core_reset()
    h.model.tc_vc = TC_VC_HIGH_ON_VC1
    await h.start_links()
    h.attach_agents()
    await h.configure()
    upstream_bridge = h.model.bridge_id(up)

    # Send two unsupported reads in turn, each needing one more VC1 credit
    for tag in (0x50, 0x51):
        raw = T.mem_read(UNCLAIMED_ADDRESS + 0x40 * tag, 4, H.HOST_RID, tag=tag, tc=5)
        wait = cocotb.start_soon(h.nonposted(up, raw, timeout=1000))
        what = f"read tag {tag:#x} with no route"
        await credit_held(h, wait, 300 if tag == 0x50 else 100, what)
        await completed_on_grant(h, wait, T.parse(raw), upstream_bridge, what)

    # Hold a read in a downstream output register and drop that link
    port = h.downstream(0)
    controller = h.controllers[port]
    controller.ready_chance = 0.0
    raw = T.mem_read(h.pref_window(port) + 0x80, 4, H.HOST_RID, tag=0x52, tc=5)
    wait = cocotb.start_soon(h.nonposted(up, raw, timeout=1000))
    sop = await presented(h, port)
    h.check(sop is not None, f"port {port}: the read was never presented")
    await h.cycles(1)
    controller.drop_link(strict=True)
    h.log.info("port %d: link down at cycle %d with the TC 5 read held", port, h.cycle)
    what = "read tag 0x52 discarded at the link fall"
    await credit_held(h, wait, 100, what)
    await completed_on_grant(h, wait, T.parse(raw), h.model.bridge_id(port), what)
    controller.ready_chance = 1.0
    await h.wait_idle(limit=1000)
    h.finish()
