# Error handling

import struct

import cocotb

from model import tlp as T
from tb import harness as H
from tb.harness import Harness

KIND_MALFORMED, KIND_OVERFLOW, KIND_UR, KIND_UNEXPECTED_CPL, KIND_POISONED = 1, 2, 3, 4, 5


async def error_log(h):
    """Pop every error log entry as (port, kind, header dword 0)."""
    entries = []
    count = await h.reg_read(H.REG_ERRLOG_COUNT)
    for _ in range(count):
        info = await h.reg_read(H.REG_ERRLOG_INFO)
        hdr0 = await h.reg_read(H.REG_ERRLOG_INFO + 4)
        await h.reg_read(H.REG_ERRLOG_HDR3)
        entries.append(((info >> 8) & 0xF, (info >> 16) & 7, hdr0))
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
    for i in range(count):
        h.write(8, 12, 0x40 * i, 64, tag=i)
        h.write(12, 8, 0x40 * i, 64, tag=i)


@cocotb.test()
async def test_malformed(dut):
    """Malformed TLPs are dropped, logged and their credits returned, while other ports run on."""
    h = await configured(dut)
    port = 3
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
    port, target = 4, 9
    h.controllers[target].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    h.controllers[target].set_hold(("ph", "pd"), True)
    for i in range(200):
        h.write(port, target, 0x100 * i, 256, tag=i % 256)
    for _ in range(100):
        await h.cycles(20)
        if h.controllers[port].blocked:
            break
    h.check(h.controllers[port].blocked is not None, "posted credits never ran out")
    raw = T.mem_write(h.address_of(target, 0xF000), bytes(256), h.port_id(port), tag=0xEE)
    queued = list(h.controllers[port].queue)
    h.controllers[port].queue.clear()
    item = h.controllers[port].send(raw, ignore_credits=True)
    await h.cycles(4)
    h.scoreboard.withdraw(item.entries)
    h.controllers[port].queue.extend(queued)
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
    h.controllers[5].send(T.mem_write(h.window(5) + 0x40, bytes(16), h.port_id(5), tag=3))
    await expect_logged(h, 5, KIND_UR, "write to the own window")

    # I/O request
    cpl = await h.nonposted(0, T.io_read(0x1000, H.HOST_RID, tag=0x22))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "I/O read got no UR completion")
    await expect_logged(h, 0, KIND_UR, "I/O request")

    # Configuration request on a downstream port
    cpl = await h.nonposted(6, T.cfg_request(False, False, 0x0100, 0, h.port_id(6), tag=0x23))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "configuration read on a downstream port got no UR")
    await expect_logged(h, 6, KIND_UR, "configuration request on a downstream port")

    # Forwarding disabled by a cleared Bus Master Enable
    bridge = H.INTERNAL_BUS << 8 | 7 << 3
    await h.cfg_write(bridge, 0x04, 0x0002)
    cpl = await h.nonposted(7, T.mem_read(H.HOST_MEMORY, 4, h.port_id(7), tag=0x24))
    h.check(cpl is not None and T.parse(cpl).cpl_status == 1, "read with Bus Master Enable clear got no UR")
    await expect_logged(h, 7, KIND_UR, "bus master disabled")
    await h.cfg_write(bridge, 0x04, 0x0006)

    # Completion with no route
    h.controllers[9].send(T.completion(0x0500, h.port_id(9), 0x25, bytes(16)))
    await expect_logged(h, 9, KIND_UNEXPECTED_CPL, "completion with no route")

    # Type 1 vendor message with local routing: dropped silently
    h.controllers[10].send(T.message(T.MSG_VENDOR_1, T.ROUTE_LOCAL, h.port_id(10), vendor_id=0x1AB4))
    await h.cycles(60)
    entries = await error_log(h)
    h.check(not entries, f"vendor message with local routing was logged: {entries}")

    # Posted request with address outside every window from a downstream port goes upstream
    h.write(11, 0, 0x80, 32, tag=0x26)
    await h.wait_idle()
    h.finish()


@cocotb.test()
async def test_poisoned(dut):
    """A poisoned TLP is forwarded unchanged and logged."""
    h = await configured(dut)
    raw = T.mem_write(h.address_of(13, 0x300), bytes(range(64)), H.HOST_RID, tag=0x31, ep=True)
    h.controllers[0].send(raw)
    await h.wait_idle()
    await expect_logged(h, 0, KIND_POISONED, "poisoned write")
    h.finish()


# Known issue: of 20 unsupported writes sent two a beat, 11 are logged and none counted as lost.
@cocotb.test(expect_fail=True)
async def test_error_log_overflow(dut):
    """Errors past sixteen entries are counted as overflow and raise the event."""
    h = await configured(dut)
    for i in range(20):
        h.controllers[5].send(T.mem_write(h.window(5) + 0x40 * i, bytes(16), h.port_id(5), tag=i))

    # Wait until the log stops changing
    count = -1
    for _ in range(20):
        await h.cycles(100)
        previous, count = count, await h.reg_read(H.REG_ERRLOG_COUNT)
        if count == previous:
            break
    overflow = await h.reg_read(0x00A4)
    status = await h.reg_read(H.REG_EVENT_STATUS)
    h.log.info("error log: %d held, %d lost, events %#x", count, overflow, status)
    h.check(count == 16 and overflow == 4, f"log holds {count} and lost {overflow}, expected 16 and 4")
    h.check(status >> 6 & 1 and status >> 5 & 1, "ERROR_LOGGED or LOG_OVERFLOW not set")
    await h.reg_write(H.REG_ERRLOG_CTRL, 0x2)
    h.check(await h.reg_read(0x00A4) == 0, "CLEAR_OVERFLOW did not clear the count")
    await error_log(h)
    h.finish()
