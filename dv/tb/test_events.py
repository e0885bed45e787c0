# Error messages, MSI and the interrupt

import struct

import cocotb

from model import tlp as T
from tb import harness as H
from tb import regs as R
from tb.controller import value_of
from tb.harness import Harness

# Bridge registers, from the configuration space of the virtual bridges
COMMAND = 0x04
CMD_ENABLES = 0x0006
CMD_SERR = 1 << 8
BRIDGE_CONTROL = 0x3C
BCR_SERR = 1 << 17
DEVICE_CONTROL = 0x48
DEVCTL_DEFAULT = 0x2810
DEVCTL_MPS_256 = 1 << 5
CERE, NFERE, FERE, URRE = 1, 2, 4, 8
MSI_CONTROL = 0x80
MSI_ENABLE = 1 << 16
MSI_ADDRESS_LOW = 0x84
MSI_ADDRESS_HIGH = 0x88
MSI_DATA = 0x8C

MESSAGES = {T.MSG_ERR_COR: "ERR_COR", T.MSG_ERR_NONFATAL: "ERR_NONFATAL", T.MSG_ERR_FATAL: "ERR_FATAL"}
QUIET = 200


class RootMonitor:
    """Takes the error messages and MSI writes that reach the root port."""

    def __init__(self, h):
        self.h = h
        self.messages = []
        self.msi = []
        self.msi_addresses = {}
        h.scoreboard.intercept = self._take

    def _take(self, egress, raw, header, cycle):
        if egress != self.h.model.upstream:
            return False
        if header.kind == "msg" and header.msg_code in MESSAGES:
            self.messages.append((header.msg_code, header.msg_route, header.rid, len(raw), cycle))
            return True
        if header.kind == "mem" and header.cls == T.CLS_P and header.address in self.msi_addresses:
            self.msi.append((raw, header, cycle))
            return True
        return False

    def take_messages(self):
        taken, self.messages = self.messages, []
        return taken

    def take_msi(self):
        taken, self.msi = self.msi, []
        return taken


def bridge_id(h, port):
    if port == h.model.upstream:
        return H.UPSTREAM_BUS << 8
    return H.INTERNAL_BUS << 8 | port << 3


async def set_bridge(h, port, devctl=0, serr=False, bridge_serr=False, command=CMD_ENABLES):
    target = bridge_id(h, port)
    await h.cfg_write(target, DEVICE_CONTROL, (DEVCTL_DEFAULT & ~0xE0) | DEVCTL_MPS_256 | devctl)
    await h.cfg_write(target, COMMAND, command | (CMD_SERR if serr else 0))
    await h.cfg_write(target, BRIDGE_CONTROL, BCR_SERR if bridge_serr else 0)


def error_tlp(h, port, kind, tag):
    """One TLP that makes the given error on the given port."""
    rid = h.port_id(port)
    if kind == "fatal":
        good = T.mem_write(h.address_of(h.downstream(0) if port == 0 else 0, 0x100), bytes(64), rid, tag=tag)
        return good[:-8]
    if kind == "nonfatal":
        if port == h.model.upstream:
            return T.mem_write(0x4000_0000 + 0x40, bytes(16), rid, tag=tag)
        return T.mem_write(h.window(port) + 0x40, bytes(16), rid, tag=tag)
    if kind == "advisory":
        if port == h.model.upstream:
            return T.mem_read(0x4000_0000 + 0x80, 4, rid, tag=tag)
        return T.mem_read(h.window(port) + 0x80, 4, rid, tag=tag)
    if kind == "unexpected":
        return T.completion(0x0500, rid, tag, bytes(16))
    if kind == "poisoned":
        target = h.downstream(0) if port == h.model.upstream else 0
        return T.mem_write(h.address_of(target, 0x200), bytes(32), rid, tag=tag, ep=True)
    raise ValueError(kind)


def expected_message(h, port, kind, devctl, serr, up_bridge_serr, up_serr):
    """The message the bridge rules give for one error, or None."""
    severity = {"fatal": "fatal", "nonfatal": "nonfatal"}.get(kind, "advisory")
    if severity == "advisory":
        code = T.MSG_ERR_COR if devctl & CERE else None
    elif severity == "nonfatal":
        code = T.MSG_ERR_NONFATAL if devctl & URRE and (devctl & NFERE or serr) else None
    else:
        code = T.MSG_ERR_FATAL if devctl & FERE or serr else None
    if code is None or port == h.model.upstream:
        return code
    if not up_bridge_serr:
        return None
    if code != T.MSG_ERR_COR and not up_serr:
        return None
    return code


@cocotb.test()
async def test_error_messages(dut):
    """ERR_COR, ERR_NONFATAL and ERR_FATAL reach the root under the bridge enables, and only then."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    monitor = RootMonitor(h)
    h.backpressure()
    up = h.model.upstream
    port = h.downstream(0)

    # Enables of the erring bridge and of the upstream bridge, and the errors tried under each
    kinds = ("fatal", "nonfatal", "advisory", "unexpected", "poisoned")
    settings = [
        (port, 0, False, False, False),
        (port, CERE | NFERE | FERE | URRE, False, False, False),
        (port, CERE | NFERE | FERE | URRE, False, True, False),
        (port, CERE | NFERE | FERE | URRE, False, True, True),
        (port, URRE, True, True, True),
        (port, 0, True, True, True),
        (port, NFERE | FERE, False, True, True),
        (up, CERE | NFERE | FERE | URRE, False, False, False),
        (up, URRE, True, False, False),
        (up, 0, False, True, True),
    ]
    tag = 0x40
    checked = 0
    for target, devctl, serr, up_bridge_serr, up_serr in settings:
        if target != up:
            await set_bridge(h, target, devctl=devctl, serr=serr)
            await set_bridge(h, up, serr=up_serr, bridge_serr=up_bridge_serr)
        else:
            await set_bridge(h, up, devctl=devctl, serr=serr or up_serr, bridge_serr=up_bridge_serr)
        await h.wait_idle()
        monitor.take_messages()
        for kind in kinds:
            expected = expected_message(h, target, kind, devctl, serr or (target == up and up_serr),
                                        up_bridge_serr, up_serr)
            h.controllers[target].send(error_tlp(h, target, kind, tag))
            tag = (tag + 1) % 256
            await h.wait_idle()
            await h.cycles(QUIET)
            seen = monitor.take_messages()
            codes = [code for code, _, _, _, _ in seen]
            want = [expected] if expected is not None else []
            h.check(codes == want,
                    f"bridge {target}, device control {devctl:#x}, SERR# {serr}, upstream bridge control "
                    f"SERR# {up_bridge_serr} and SERR# {up_serr}: {kind} error sent "
                    f"{[MESSAGES[c] for c in codes]}, expected {[MESSAGES[c] for c in want]}")
            for code, route, rid, length, _ in seen:
                h.check(route == T.ROUTE_TO_RC and rid == bridge_id(h, target) and length == 16,
                        f"{MESSAGES[code]} with routing {route}, requester {rid:#06x} and {length} bytes, "
                        f"expected routing 0, requester {bridge_id(h, target):#06x} and a 4-dword header")
            checked += 1
        h.log.info("bridge %d with device control %#x, SERR# %d, upstream bridge control SERR# %d, "
                   "upstream SERR# %d: %d error kinds checked", target, devctl, serr, up_bridge_serr,
                   up_serr, len(kinds))
    h.log.info("%d error cases checked against the message rules", checked)
    h.finish()


async def program_msi(h, port, address, data, enable=True):
    target = bridge_id(h, port)
    await h.cfg_write(target, MSI_ADDRESS_LOW, address & 0xFFFFFFFC)
    await h.cfg_write(target, MSI_ADDRESS_HIGH, address >> 32)
    await h.cfg_write(target, MSI_DATA, data)
    await h.cfg_write(target, MSI_CONTROL, MSI_ENABLE if enable else 0)


def check_msi(h, taken, port, address, data, label):
    h.check(len(taken) == 1, f"{label}: {len(taken)} MSI writes, expected one")
    for raw, header, cycle in taken:
        dw0, dw1 = struct.unpack_from(">LL", raw, 0)
        four = bool(address >> 32)
        fmt = dw0 >> 29
        payload = raw[16:] if four else raw[12:]
        problems = []
        if fmt != (3 if four else 2) or (dw0 >> 24) & 0x1F:
            problems.append(f"format {fmt} type {(dw0 >> 24) & 0x1F}")
        if dw0 & 0x3FF != 1:
            problems.append(f"length {dw0 & 0x3FF}")
        if dw1 >> 16 != bridge_id(h, port):
            problems.append(f"requester {dw1 >> 16:#06x}")
        if (dw1 >> 8) & 0xFF:
            problems.append(f"tag {(dw1 >> 8) & 0xFF}")
        if dw1 & 0xFF != 0x0F:
            problems.append(f"byte enables {dw1 & 0xFF:#x}")
        if header.address != address:
            problems.append(f"address {header.address:#x}")
        if len(payload) != 4 or payload[0] | payload[1] << 8 != data:
            problems.append(f"payload {payload.hex()}")
        h.check(not problems, f"{label}: MSI of bridge {port} has {', '.join(problems)}")


async def settle(h, cycles=QUIET):
    await h.wait_idle()
    await h.cycles(cycles)


@cocotb.test()
async def test_msi_and_interrupt(dut):
    """Switch events through the upstream bridge and link events through each downstream bridge."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    monitor = RootMonitor(h)
    h.backpressure()
    up = h.model.upstream
    event_error = R.reg("EVENT_ERROR_LOGGED_MASK")

    # The root programs every bridge's MSI as enumeration would
    switch_address, switch_data = 0xFEE0_1000, 0x4321
    await program_msi(h, up, switch_address, switch_data)
    links = {}
    for index, port in enumerate(h.model.downstream_ports()):
        address = 0xFEE0_2000 + 0x10 * port if index % 2 == 0 else 0x1_0000_0000 + 0x10 * port
        links[port] = (address, 0x100 + port)
        await program_msi(h, port, address, 0x100 + port)
    monitor.msi_addresses = {switch_address: up, **{a: p for p, (a, _) in links.items()}}
    h.log.info("MSI programmed on %d bridges", h.num_ports)

    # An enabled event sends one MSI and raises o_irq
    port = h.downstream(0)
    await h.reg_write(H.REG_EVENT_ENABLE, event_error)
    h.controllers[port].send(error_tlp(h, port, "nonfatal", 1))
    await settle(h)
    check_msi(h, monitor.take_msi(), up, switch_address, switch_data, "error logged")
    h.check(value_of(dut.o_irq) == 1, "o_irq low with ERROR_LOGGED pending")
    pending = await h.reg_read(R.reg("EVENT_PENDING"))
    h.check(pending == event_error, f"EVENT_PENDING reads {pending:#x}, expected {event_error:#x}")

    # A second error while the event is pending sends nothing
    h.controllers[port].send(error_tlp(h, port, "nonfatal", 2))
    await settle(h)
    h.check(not monitor.take_msi(), "MSI sent again for an event already pending")

    # Clearing the event drops o_irq, and the next error sends again
    await h.reg_write(H.REG_EVENT_STATUS, event_error)
    await h.cycles(4)
    h.check(value_of(dut.o_irq) == 0, "o_irq high after the event was cleared")
    h.controllers[port].send(error_tlp(h, port, "nonfatal", 3))
    await settle(h)
    check_msi(h, monitor.take_msi(), up, switch_address, switch_data, "error logged after the clear")
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)
    await h.cycles(4)

    # A masked event sets its status only; unmasking raises o_irq
    await h.reg_write(H.REG_EVENT_ENABLE, 0)
    h.controllers[port].send(error_tlp(h, port, "nonfatal", 4))
    await settle(h)
    h.check(not monitor.take_msi(), "MSI sent for a masked event")
    h.check(value_of(dut.o_irq) == 0, "o_irq high for a masked event")
    status = await h.reg_read(H.REG_EVENT_STATUS)
    h.check(status & event_error, "ERROR_LOGGED not set while masked")
    await h.reg_write(H.REG_EVENT_ENABLE, event_error)
    await h.cycles(4)
    h.check(value_of(dut.o_irq) == 1, "o_irq low after the pending event was unmasked")
    await settle(h)
    h.log.info("unmasking a set event sent %d MSI (the rule does not fix this)", len(monitor.take_msi()))
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)

    # With MSI Enable clear on the upstream bridge, events raise o_irq and send nothing
    await program_msi(h, up, switch_address, switch_data, enable=False)
    h.controllers[port].send(error_tlp(h, port, "nonfatal", 5))
    await settle(h)
    h.check(not monitor.take_msi(), "MSI sent with MSI Enable clear")
    h.check(value_of(dut.o_irq) == 1, "o_irq low with ERROR_LOGGED pending")
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)
    await program_msi(h, up, switch_address, switch_data)

    # A plane that finishes its drain is an event too
    plane = h.num_planes - 1
    await h.reg_write(H.REG_EVENT_ENABLE, R.reg("EVENT_PLANE_DISABLED_MASK", plane))
    await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes & ~(1 << plane))
    await settle(h)
    check_msi(h, monitor.take_msi(), up, switch_address, switch_data, f"plane {plane} disabled")
    h.check(value_of(dut.o_irq) == 1, "o_irq low with PLANE_DISABLED pending")
    await h.reg_write(H.REG_PLANE_ENABLE, h.all_planes)
    await h.reg_write(H.REG_EVENT_STATUS, 0xFFFFFFFF)
    await h.reg_write(H.REG_EVENT_ENABLE, 0)
    await h.cycles(4)
    h.check(value_of(dut.o_irq) == 0, "o_irq high with nothing pending")
    h.log.info("switch events: MSI, o_irq, status, enable and pending checked")

    # Each link change sends one MSI through the bridge of its port
    for port, (address, data) in links.items():
        controller = h.controllers[port]
        controller.drop_link()
        await settle(h)
        check_msi(h, monitor.take_msi(), port, address, data, f"port {port} link down")
        await controller.start_link()
        await settle(h)
        check_msi(h, monitor.take_msi(), port, address, data, f"port {port} link up")
    h.log.info("link events: MSI from %d downstream bridges checked", len(links))

    # Without MSI Enable, or without Bus Master Enable, a link change sends nothing
    first, second = h.pick_ports(0, 1)
    await program_msi(h, first, *links[first], enable=False)
    await h.cfg_write(bridge_id(h, second), COMMAND, 0x0002)
    for port in (first, second):
        h.controllers[port].drop_link()
        await settle(h)
        await h.controllers[port].start_link()
        await settle(h)
    h.check(not monitor.take_msi(), "MSI sent by a bridge without MSI Enable or Bus Master Enable")
    await h.cfg_write(bridge_id(h, second), COMMAND, CMD_ENABLES)
    h.log.info("link events without MSI Enable or Bus Master Enable sent nothing")
    h.finish()
