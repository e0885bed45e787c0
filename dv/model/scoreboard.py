# Conservation, ordering and exit-bound checks

import collections
import itertools
import struct

from . import tlp as T
from .ordering import may_pass
from .routing import Route

EXIT_BOUND = 20000
CPL_UR = 1


class Entry:
    __slots__ = ("uid", "ingress", "egress", "vc", "header", "raw", "first_in", "accept",
                 "withheld", "optional", "done", "kind")

    def __init__(self, uid, ingress, egress, vc, header, raw, first_in, kind):
        self.uid = uid
        self.ingress = ingress
        self.egress = egress
        self.vc = vc
        self.header = header
        self.raw = raw
        self.first_in = first_in
        self.accept = first_in
        self.withheld = 0
        self.optional = False
        self.done = False
        self.kind = kind


class Scoreboard:
    """Predicts every TLP the switch must send and checks what it sends."""

    def __init__(self, model, log, withheld=None, exit_bound=EXIT_BOUND):
        self.model = model
        self.log = log
        self.withheld = withheld or (lambda port: 0)
        self.exit_bound = exit_bound
        self.uids = itertools.count()
        self.pending = collections.defaultdict(lambda: collections.defaultdict(collections.deque))
        self.domains = collections.defaultdict(list)
        self.switch_cpl = {}
        self.errors = []
        self.routes = collections.Counter()
        self.port_routes = collections.Counter()
        self.intercept = None
        self.delivered = collections.Counter()
        self.delivered_bytes = collections.Counter()
        self.generated = []
        self.latencies = []
        self.lost_in_reset = 0
        self.last_progress = 0
        self.intx_sources = {}
        self.intx_root = {}
        self.max_errors = 20
        self.on_delivery = None

    # Error reporting
    def fail(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.max_errors:
            self.log.error("%s", text)

    # Traffic into the switch
    def sent(self, ingress, raw, cycle, ended=True):
        """Record a TLP whose first beat entered on ingress; returns its route."""
        h = T.parse(raw)
        route = self.model.route(ingress, raw, ended)
        self.routes[route.action] += 1
        self.port_routes[(ingress, route.action)] += 1
        if route.action in ("malformed", "unexpected", "silent") or (route.action == "ur" and h.cls == T.CLS_P):
            self.port_routes[(ingress, "dropped")] += 1
        entries = []
        if route.action in ("fwd", "intx"):
            entries.append(self._expect(ingress, route.egress, h, route.raw, cycle, route.action))
        elif route.action == "bcast":
            for port in route.mask:
                entries.append(self._expect(ingress, port, h, route.raw, cycle, "fwd"))
        elif route.action == "ur" and h.cls == T.CLS_NP:
            self.switch_cpl[(ingress, h.rid, h.tag)] = ("ur", cycle)
        elif route.action == "local":
            self._local(ingress, h, raw, cycle)
        if route.action == "intx":
            self._intx_source(ingress, h)
        return route, entries

    def accepted(self, entries, cycle):
        """Mark the cycle of a TLP's last beat in."""
        for entry in entries:
            entry.accept = cycle
            entry.withheld = self.withheld(entry.egress)

    def _expect(self, ingress, egress, h, raw, cycle, kind):
        entry = Entry(next(self.uids), ingress, egress, self.model.vc_of(h.tc), h, raw, cycle, kind)
        entry.optional = kind == "intx"
        self.pending[egress][raw].append(entry)
        self.domains[(ingress, egress, entry.vc)].append(entry)
        return entry

    def _local(self, ingress, h, raw, cycle):
        if h.kind in ("cfg0", "cfg1"):
            if h.kind == "cfg0" and h.fmt & 2:
                self.model.upstream_bus = h.target_id >> 8
            port = self.model.port_of_bridge_id(h.target_id)
            if h.kind == "cfg0":
                port = self.model.upstream
            if port is not None and h.fmt & 2:
                value, = struct.unpack_from("<L", raw, 12)
                first_be = raw[7] & 0xF
                self.model.config_write(port, h.address, value, first_be)
            self.switch_cpl[(ingress, h.rid, h.tag)] = ("cfg", cycle)

    def withdraw(self, entries):
        """Expect these TLPs to be dropped after all, for example on receiver overflow."""
        for entry in entries:
            queue = self.pending[entry.egress].get(entry.raw)
            if queue and entry in queue:
                queue.remove(entry)
                if not queue:
                    del self.pending[entry.egress][entry.raw]
            domain = self.domains[(entry.ingress, entry.egress, entry.vc)]
            if entry in domain:
                domain.remove(entry)

    # INTx wire tracking
    def _intx_source(self, ingress, h):
        pin = (h.msg_code - T.MSG_ASSERT_INTA) % 4
        asserted = h.msg_code < T.MSG_DEASSERT_INTA
        self.intx_sources[(ingress, pin)] = asserted

    def intx_expected_wires(self):
        wires = [False] * 4
        for (port, pin), asserted in self.intx_sources.items():
            if asserted:
                wires[self.model.intx_upstream_pin(port, pin)] = True
        return wires

    # Traffic out of the switch
    def received(self, egress, raw, cycle):
        h = T.parse(raw)
        self.last_progress = cycle
        if self.intercept is not None and self.intercept(egress, raw, h, cycle):
            return
        bucket = self.pending[egress]
        if h.kind == "msg" and T.MSG_ASSERT_INTA <= h.msg_code < T.MSG_DEASSERT_INTA + 4:
            self._received_intx(egress, raw, h, cycle)
            return
        queue = bucket.get(raw)
        if queue:
            entry = queue.popleft()
            if not queue:
                del bucket[raw]
            self._deliver(entry, h, cycle)
            return
        key = (egress, h.target_id, h.tag) if h.kind == "cpl" else None
        if key and key in self.switch_cpl:
            expected, sent_cycle = self.switch_cpl.pop(key)
            if expected == "ur" and h.cpl_status != CPL_UR:
                self.fail(f"port {egress}: completion for tag {h.tag} has status {h.cpl_status}, expected UR")
            self.generated.append((egress, cycle, T.describe(raw)))
            return
        if h.kind == "msg" and h.msg_code in (T.MSG_ERR_COR, T.MSG_ERR_NONFATAL, T.MSG_ERR_FATAL,
                                              T.MSG_VENDOR_1, T.MSG_PME_TO_ACK):
            self.generated.append((egress, cycle, T.describe(raw)))
            return
        self.fail(f"cycle {cycle} port {egress}: unexpected TLP ({T.describe(raw)}), "
                  "not sent by any ingress, duplicated or altered")

    def _deliver(self, entry, h, cycle):
        entry.done = True
        domain = self.domains[(entry.ingress, entry.egress, entry.vc)]
        for earlier in domain:
            if earlier is entry:
                break
            if not earlier.done and not earlier.optional and not may_pass(h, earlier.header):
                self.fail(f"cycle {cycle}: ordering violation from port {entry.ingress} to "
                          f"{entry.egress} VC{entry.vc}: {T.describe(entry.raw)} passed "
                          f"{T.describe(earlier.raw)}")
        domain.remove(entry)
        latency = cycle - entry.first_in
        allowed = self.exit_bound + self.withheld(entry.egress) - entry.withheld
        if cycle - entry.accept > allowed:
            self.fail(f"port {entry.ingress} to {entry.egress}: TLP left {cycle - entry.accept} "
                      f"cycles after it was accepted, above the bound of {allowed}")
        self.latencies.append((entry.ingress, entry.egress, h.length * 4, latency))
        self.delivered[entry.egress] += 1
        self.delivered_bytes[entry.egress] += len(entry.raw)
        if self.on_delivery:
            self.on_delivery(entry, cycle)

    def _received_intx(self, egress, raw, h, cycle):
        if egress != self.model.upstream:
            self.fail(f"port {egress}: INTx message left a downstream port")
            return
        pin = (h.msg_code - T.MSG_ASSERT_INTA) % 4
        asserted = h.msg_code < T.MSG_DEASSERT_INTA
        if self.intx_root.get(pin, False) == asserted:
            self.fail(f"cycle {cycle}: INTx message for pin {pin} does not change the collapsed wire")
        self.intx_root[pin] = asserted
        for queue_raw, queue in list(self.pending[egress].items()):
            for entry in queue:
                if entry.kind == "intx":
                    swizzled = self.model.intx_upstream_pin(entry.ingress, (entry.header.msg_code - T.MSG_ASSERT_INTA) % 4)
                    same_value = (entry.header.msg_code < T.MSG_DEASSERT_INTA) == asserted
                    if swizzled == pin and same_value and entry.header.rid == h.rid:
                        queue.remove(entry)
                        self._deliver(entry, h, cycle)
                        if not queue:
                            del self.pending[egress][queue_raw]
                        return
        self.generated.append((egress, cycle, T.describe(raw)))

    # Link and reset events
    def link_down(self, port):
        """TLPs queued for a port whose link fell are discarded, and non-posted ones get UR."""
        for queue in self.pending[port].values():
            for entry in queue:
                if not entry.optional:
                    entry.optional = True
                    if entry.header.cls == T.CLS_NP:
                        self.switch_cpl.setdefault((entry.ingress, entry.header.rid, entry.header.tag),
                                                   ("ur", entry.first_in))

    def core_reset(self):
        """Everything inside the core is lost at a core reset."""
        count = sum(len(q) for bucket in self.pending.values() for q in bucket.values())
        self.lost_in_reset += count
        self.pending.clear()
        self.domains.clear()
        self.switch_cpl.clear()
        self.intx_sources.clear()
        self.intx_root.clear()
        self.model.upstream_bus = 0
        for bridge in self.model.bridges:
            bridge.regs.clear()

    # Queries
    def outstanding(self, include_optional=False):
        count = 0
        for bucket in self.pending.values():
            for queue in bucket.values():
                count += sum(1 for e in queue if include_optional or not e.optional)
        count += sum(1 for value in self.switch_cpl.values() if not value[0].endswith("optional"))
        return count

    def missing(self):
        result = []
        for egress, bucket in self.pending.items():
            for queue in bucket.values():
                for entry in queue:
                    if not entry.optional:
                        result.append(f"port {entry.ingress} to {egress}: {T.describe(entry.raw)}")
        for (port, rid, tag), (kind, cycle) in self.switch_cpl.items():
            if not kind.endswith("optional"):
                result.append(f"port {port}: no {kind} completion for requester {rid:04x} tag {tag}")
        return result

    def check_end(self):
        """Fail on anything still missing and on a wrong INTx wire state."""
        for text in self.missing()[:self.max_errors]:
            self.fail(f"lost: {text}")
        wires = self.intx_expected_wires()
        for pin in range(4):
            if self.intx_sources and self.intx_root.get(pin, False) != wires[pin]:
                self.fail(f"INTx pin {pin} at the root is {self.intx_root.get(pin, False)}, sources say {wires[pin]}")
        return not self.errors
