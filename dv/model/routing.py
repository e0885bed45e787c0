# Switch routing model

import struct
from dataclasses import dataclass, field

from . import tlp as T

ROLE_DOWN, ROLE_UP, ROLE_ISW = 0, 1, 2

# Type 1 header offsets
REG_COMMAND = 0x04
REG_BUS = 0x18
REG_MEM = 0x20
REG_PREF = 0x24
REG_PREF_BASE_HI = 0x28
REG_PREF_LIMIT_HI = 0x2C
REG_BRIDGE_CTRL = 0x3C
CMD_MSE = 1 << 1
CMD_BME = 1 << 2


class Bridge:
    """The routing registers of one virtual PCI-to-PCI bridge."""

    def __init__(self):
        self.regs = {}
        self.pcie_cap = None

    def read(self, offset):
        return self.regs.get(offset & 0xFFC, 0)

    def write(self, offset, value, byte_enable=0xF):
        offset &= 0xFFC
        mask = 0
        for lane in range(4):
            if byte_enable >> lane & 1:
                mask |= 0xFF << (8 * lane)
        self.regs[offset] = (self.read(offset) & ~mask) | (value & mask)

    @property
    def command(self):
        return self.read(REG_COMMAND) & 0xFFFF

    @property
    def mem_enable(self):
        return bool(self.command & CMD_MSE)

    @property
    def bus_master(self):
        return bool(self.command & CMD_BME)

    @property
    def buses(self):
        value = self.read(REG_BUS)
        return value & 0xFF, (value >> 8) & 0xFF, (value >> 16) & 0xFF

    def bus_in_range(self, bus):
        _, secondary, subordinate = self.buses
        return secondary != 0 and secondary <= bus <= subordinate

    def windows(self):
        result = []
        mem = self.read(REG_MEM)
        base = (mem & 0xFFF0) << 16
        limit = ((mem >> 16) & 0xFFF0) << 16 | 0xFFFFF
        if base <= limit:
            result.append((base, limit, True))
        pref = self.read(REG_PREF)
        base = (self.read(REG_PREF_BASE_HI) << 32) | (pref & 0xFFF0) << 16
        limit = (self.read(REG_PREF_LIMIT_HI) << 32) | ((pref >> 16) & 0xFFF0) << 16 | 0xFFFFF
        if base <= limit:
            result.append((base, limit, False))
        return result

    def claims(self, address):
        # The memory window decodes only addresses below 4 GB
        return any(base <= address <= limit and not (low_only and address >> 32)
                   for base, limit, low_only in self.windows())

    @property
    def mps_bytes(self):
        if self.pcie_cap is None:
            return 128
        return 128 if (self.read(self.pcie_cap + 8) >> 5) & 7 == 0 else 256


@dataclass
class Route:
    action: str
    egress: int = -1
    mask: list = field(default_factory=list)
    raw: bytes = b""
    reason: str = ""


class SwitchModel:
    """Routing, configuration and error rules of the switch, from its specification."""

    def __init__(self, num_ports=16, upstream=0, roles=None, tc_vc=0):
        self.num_ports = num_ports
        self.upstream = upstream
        self.roles = roles or [ROLE_UP if p == upstream else ROLE_DOWN for p in range(num_ports)]
        self.tc_vc = tc_vc
        self.bridges = [Bridge() for _ in range(num_ports)]
        self.link_up = [False] * num_ports
        self.upstream_bus = 0

    # Identity
    def vc_of(self, tc):
        return (self.tc_vc >> tc) & 1

    def downstream_ports(self):
        return [p for p in range(self.num_ports) if p != self.upstream]

    def bridge_id(self, port):
        if port == self.upstream:
            return self.upstream_bus << 8
        return self.bridges[self.upstream].buses[1] << 8 | port << 3

    def port_of_bridge_id(self, target):
        if target == self.bridge_id(self.upstream):
            return self.upstream
        bus, device, function = target >> 8, (target >> 3) & 0x1F, target & 7
        internal = self.bridges[self.upstream].buses[1]
        if internal and bus == internal and function == 0 and device < self.num_ports \
                and device != self.upstream:
            return device
        return None

    def is_bridge_id(self, target):
        """True when target is the ID of one of the switch's bridges as configured so far.

        The upstream bridge counts only once it has captured a bus number, because until then its
        ID reads as 0000h, the root complex's own.
        """
        port = self.port_of_bridge_id(target)
        return port is not None and (port != self.upstream or self.upstream_bus != 0)

    def mps(self, port):
        return self.bridges[port].mps_bytes

    # Configuration snooping
    def config_write(self, port, offset, value, byte_enable):
        self.bridges[port].write(offset, value, byte_enable)

    # Format checks of the ingress, in their order
    def malformed(self, ingress, raw, ended=True):
        dw0 = int.from_bytes(raw[0:4], "big")
        fmt, typ = dw0 >> 29, (dw0 >> 24) & 0x1F
        h = T.parse(raw)
        if fmt > 3 or h.kind == "unknown":
            return "format or type"
        if h.kind in ("cfg0", "cfg1", "io") and (dw0 & 0x3FF) != 1:
            return "length of a configuration or I/O request"
        if h.has_data and h.length * 4 > self.mps(ingress):
            return "payload over Max_Payload_Size"
        if h.kind == "msg" and T.MSG_ASSERT_INTA <= h.msg_code < T.MSG_DEASSERT_INTA + 4 \
                and ingress == self.upstream:
            return "INTx on the upstream port"
        if not ended:
            return "missing end"
        if len(raw) // 4 != h.dwords:
            return "dwords received differ from the header"
        return None

    # Routing
    def route(self, ingress, raw, ended=True):
        reason = self.malformed(ingress, raw, ended)
        if reason:
            return Route("malformed", reason=reason)
        h = T.parse(raw)
        up = ingress == self.upstream
        if h.kind == "mem" or h.kind == "atomic":
            return self._route_address(ingress, h, raw)
        if h.kind == "io":
            return Route("ur", reason="I/O request")
        if h.kind in ("cfg0", "cfg1"):
            if not up:
                return Route("ur", reason="configuration request on a downstream port")
            return self._route_config(h, raw)
        if h.kind == "cpl":
            return self._route_id(ingress, h, raw, completion=True)
        if h.kind == "msg":
            return self._route_message(ingress, h, raw)
        return Route("malformed", reason="unknown type")

    def _usable(self, port, ingress):
        return port != ingress and self.link_up[port]

    def _claims(self, port, address):
        return self.bridges[port].claims(address)

    def _downstream_claim(self, address):
        for port in self.downstream_ports():
            if self._claims(port, address):
                return port
        return None

    def _route_address(self, ingress, h, raw, checks=True):
        up = ingress == self.upstream
        no_route = Route("ur", reason="no route for address")
        if up:
            if not self._claims(self.upstream, h.address):
                return no_route
            port = self._downstream_claim(h.address)
            if port is None or not self._usable(port, ingress):
                return no_route
            if checks and not (self.bridges[self.upstream].mem_enable and self.bridges[port].mem_enable):
                return Route("ur", reason="memory space disabled")
            return Route("fwd", port, raw=raw)
        if self._claims(ingress, h.address):
            return Route("ur", reason="address in the own window")
        port = self._downstream_claim(h.address)
        if port is None:
            if self._claims(self.upstream, h.address):
                return no_route
            port = self.upstream
            egress_enable = self.bridges[self.upstream].bus_master
        else:
            egress_enable = self.bridges[port].mem_enable
        if not self._usable(port, ingress):
            return no_route
        if checks and not (self.bridges[ingress].bus_master and egress_enable):
            return Route("ur", reason="forwarding disabled")
        return Route("fwd", port, raw=raw)

    def _route_id(self, ingress, h, raw, completion):
        target = h.target_id
        no_route = Route("unexpected" if completion else "ur", reason="no route for ID")
        bus = target >> 8
        _, internal, last = self.bridges[self.upstream].buses

        # The upstream bridge answers to its captured bus number, a downstream bridge to device
        # d of the internal bus, both at function 0 only
        if self.port_of_bridge_id(target) is not None:
            return Route("local", reason="one of the switch's bridges")
        if internal and bus == internal:
            return no_route
        if not (internal <= bus <= last):
            if ingress == self.upstream or not self._usable(self.upstream, ingress):
                return no_route
            return Route("fwd", self.upstream, raw=raw)
        for port in self.downstream_ports():
            if self.bridges[port].bus_in_range(bus):
                if not self._usable(port, ingress):
                    return no_route
                return Route("fwd", port, raw=raw)
        return no_route

    def _route_config(self, h, raw):
        if h.kind == "cfg0":
            return Route("local", reason="upstream bridge")
        bus = h.target_id >> 8
        _, internal, last = self.bridges[self.upstream].buses
        if internal and bus == internal:
            if self.port_of_bridge_id(h.target_id) is None:
                return Route("ur", reason="no bridge at that device")
            return Route("local", reason="downstream bridge")
        if not (internal and internal <= bus <= last):
            return Route("ur", reason="bus outside the upstream range")
        for port in self.downstream_ports():
            _, secondary, _ = self.bridges[port].buses
            if self.bridges[port].bus_in_range(bus):
                if not self._usable(port, self.upstream):
                    return Route("ur", reason=f"link down on port {port}")
                if bus == secondary:
                    if (h.target_id >> 3) & 0x1F:
                        return Route("ur", reason="only device 0 sits on a downstream link")
                    return Route("fwd", port, raw=T.type0_rewrite(raw))
                return Route("fwd", port, raw=raw)
        return Route("ur", reason="bus in no range")

    def _route_message(self, ingress, h, raw):
        up = ingress == self.upstream
        if h.msg_code in range(T.MSG_ASSERT_INTA, T.MSG_DEASSERT_INTA + 4):
            if up:
                return Route("malformed", reason="INTx on the upstream port")
            return Route("intx", self.upstream, raw=raw)
        if h.msg_route == T.ROUTE_TO_RC:
            if up or not self._usable(self.upstream, ingress):
                return Route("ur", reason="message to the root without a route")
            return Route("fwd", self.upstream, raw=raw)
        if h.msg_route == T.ROUTE_ADDR:
            return self._route_address(ingress, h, raw, checks=False)
        if h.msg_route == T.ROUTE_ID:
            return self._route_id(ingress, h, raw, completion=False)
        if h.msg_route == T.ROUTE_BCAST:
            if not up:
                return Route("ur", reason="broadcast from a downstream port")
            mask = [p for p in range(self.num_ports) if self._usable(p, ingress)]
            if not mask:
                return Route("silent", reason="broadcast with no port up")
            return Route("bcast", mask=mask, raw=raw)
        if h.msg_route == T.ROUTE_GATHER and up:
            return Route("ur", reason="gathered message on the upstream port")
        if h.msg_route == T.ROUTE_LOCAL and h.msg_code == T.MSG_VENDOR_1:
            if self.roles[ingress] == ROLE_ISW:
                return Route("local", reason="peer notice")
            return Route("silent", reason="vendor message with local routing")
        return Route("local", reason="local or gathered message")

    # INTx swizzle at the upstream port
    def intx_upstream_pin(self, ingress, pin):
        return (pin + ingress) % 4
